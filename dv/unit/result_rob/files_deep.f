rtl/pac_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/common/pac_rr_arbiter.sv
rtl/common/pac_ram_1r1w.sv
rtl/pac_result_rob.sv
rtl/checkers/pac_rr_arbiter_checker.sv
rtl/checkers/pac_ram_checker.sv
rtl/checkers/pac_result_rob_checker.sv
dv/unit/result_rob/tb_result_rob_deep.sv
