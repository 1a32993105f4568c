[tasks]
counts
sums
admission
pool
cover

[options]
counts: mode bmc
sums: mode prove
admission: mode prove
pool: mode bmc
cover: mode cover
timeout 900
counts: depth 5
sums: depth 1
admission: depth 1
pool: depth 5
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -DPAC_SMALL --top pac_key_budget_formal pac_pkg.sv pac_key_budget.sv pac_key_budget_formal.sv
prep -top pac_key_budget_formal
counts: chformal -cover -remove
counts: chformal -remove c:*a_pool_* c:*i_pool_* c:*a_reserve_budget* c:*a_limit* c:*a_convert_first* c:*_sum_*
counts: chformal -assert2assume c:*i_past_*
sums: chformal -cover -remove
sums: chformal -remove c:*a_pool_* c:*i_pool_* c:*a_reserve_budget* c:*a_limit* c:*a_convert_first*
sums: chformal -assert2assume c:*a_* c:*i_* %u c:*_sum_* %d
admission: chformal -cover -remove
admission: chformal -remove c:*a_pool_* c:*i_pool_* c:*a_reserve_budget*
admission: chformal -assert2assume c:*a_* c:*i_* %u c:*a_limit* c:*a_convert_first* %u %d
pool: chformal -cover -remove
pool: chformal -assert2assume c:*a_* c:*i_* %u c:*a_pool_* c:*i_pool_* %u c:*a_reserve_budget* %u %d
cover: chformal -assert -remove
opt -fast

[files]
rtl/pac_pkg.sv
rtl/pac_key_budget.sv
formal/pac_key_budget_formal.sv
