rtl/pac_pkg.sv
rtl/pac_regs.sv
rtl/pac_counters.sv
rtl/checkers/pac_regs_checker.sv
rtl/checkers/pac_counters_checker.sv
dv/unit/regs/tb_regs.sv
