rtl/pac_pkg.sv
rtl/pac_update_engine.sv
rtl/checkers/pac_update_engine_checker.sv
dv/unit/update/tb_update_engine.sv
