rtl/checkers/pac_bucket_match_checker.sv
rtl/checkers/pac_counters_checker.sv
rtl/checkers/pac_index_stage_checker.sv
rtl/checkers/pac_ingress_checker.sv
rtl/checkers/pac_key_budget_checker.sv
rtl/checkers/pac_key_buffer_checker.sv
rtl/checkers/pac_key_select_checker.sv
rtl/checkers/pac_pass_sched_checker.sv
rtl/checkers/pac_ram_checker.sv
rtl/checkers/pac_regs_checker.sv
rtl/checkers/pac_result_rob_checker.sv
rtl/checkers/pac_rr_arbiter_checker.sv
rtl/checkers/pac_skid_buffer_checker.sv
rtl/checkers/pac_spill_table_checker.sv
rtl/checkers/pac_update_engine_checker.sv
