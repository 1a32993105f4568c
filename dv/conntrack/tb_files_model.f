dv/conntrack/pac_ct_tb_pkg.sv
dv/conntrack/tb_ct_model_selftest.sv
