rtl/conntrack/checkers/pac_ct_hash_checker.sv
rtl/conntrack/checkers/pac_ct_sched_checker.sv
rtl/conntrack/checkers/pac_ct_cuckoo_checker.sv
rtl/conntrack/checkers/pac_ct_stash_checker.sv
rtl/conntrack/checkers/pac_ct_track_checker.sv
rtl/conntrack/checkers/pac_ct_table_checker.sv
rtl/conntrack/checkers/pac_ct_ingress_checker.sv
rtl/conntrack/checkers/pac_ct_counters_checker.sv
rtl/conntrack/checkers/pac_ct_regs_checker.sv
rtl/conntrack/checkers/pac_ct_aging_checker.sv
