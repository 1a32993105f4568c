rtl/pac_pkg.sv
-f rtl/macros/pac_macros.f
rtl/common/pac_skid_buffer.sv
rtl/common/pac_rr_arbiter.sv
rtl/common/pac_ram_1r1w.sv
rtl/pac_ingress.sv
rtl/pac_key_budget.sv
rtl/pac_key_buffer.sv
rtl/checkers/pac_ram_checker.sv
rtl/checkers/pac_skid_buffer_checker.sv
rtl/checkers/pac_rr_arbiter_checker.sv
rtl/checkers/pac_ingress_checker.sv
rtl/checkers/pac_key_budget_checker.sv
rtl/checkers/pac_key_buffer_checker.sv
dv/unit/key_buffer/tb_key_buffer.sv
