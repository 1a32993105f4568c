rtl/pac_pkg.sv
rtl/common/pac_reset_sync.sv
rtl/common/pac_skid_buffer.sv
rtl/common/pac_rr_arbiter.sv
rtl/common/pac_ram_sp.sv
rtl/common/pac_ram_1r1w.sv
rtl/pac_ingress.sv
rtl/pac_key_budget.sv
rtl/pac_key_buffer.sv
rtl/pac_pass_sched.sv
rtl/pac_key_select.sv
rtl/pac_index_stage.sv
rtl/pac_rule_match.sv
rtl/pac_bucket_match.sv
rtl/pac_spill_table.sv
rtl/pac_result_rob.sv
rtl/pac_update_engine.sv
rtl/pac_regs.sv
rtl/pac_counters.sv
rtl/pac_top.sv
