rtl/pac_pkg.sv
-f rtl/macros/pac_macros.f
rtl/common/pac_ram_sp.sv
rtl/pac_rule_match.sv
rtl/pac_bucket_match.sv
rtl/pac_spill_table.sv
rtl/checkers/pac_bucket_match_checker.sv
rtl/checkers/pac_spill_table_checker.sv
dv/unit/match/tb_match.sv
