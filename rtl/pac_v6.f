+define+PAC_V6
-f rtl/pac_v4.f
