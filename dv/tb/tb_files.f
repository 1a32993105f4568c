-f rtl/pac_v4.f
-f rtl/macros/pac_macros.f
-f rtl/checkers/pac_checkers.f
+incdir+dv/tb
dv/tb/pac_tb_rule_pkg.sv
dv/tb/pac_tb_builder_pkg.sv
dv/tb/pac_tb_pkg.sv
dv/tb/tb_key_source.sv
dv/tb/tb_result_sink.sv
dv/tb/tb_update_driver.sv
dv/tb/tb_axil_master.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_top.sv
dv/tb/tb_coverage.sv
dv/tb/tb_regs_header.c
