rtl/pac_pkg.sv
rtl/pac_pass_sched.sv
rtl/checkers/pac_pass_sched_checker.sv
dv/unit/pass_sched/tb_pass_sched.sv
