-f rtl/conntrack/pac_ct_v4.f
-f rtl/macros/pac_macros.f
-f rtl/conntrack/checkers/pac_ct_checkers.f
+incdir+dv/conntrack
dv/conntrack/pac_ct_tb_pkg.sv
dv/conntrack/tb_ct_key_source.sv
dv/conntrack/tb_ct_stream_sink.sv
dv/conntrack/tb_ct_axil_master.sv
dv/conntrack/tb_ct_scoreboard.sv
dv/conntrack/tb_ct_top.sv
dv/conntrack/tb_ct_top_full.sv
