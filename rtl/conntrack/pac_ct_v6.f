+define+PAC_V6
-f rtl/conntrack/pac_ct_v4.f
