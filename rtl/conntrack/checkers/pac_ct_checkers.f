rtl/conntrack/checkers/pac_ct_hash_checker.sv
