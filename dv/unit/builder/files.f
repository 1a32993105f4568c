dv/tb/pac_tb_rule_pkg.sv
dv/tb/pac_tb_builder_pkg.sv
dv/unit/builder/tb_builder.sv
