rtl/pac_pkg.sv
rtl/pac_regs.sv
rtl/checkers/pac_regs_checker.sv
dv/unit/regs/tb_regs.sv
