[tasks]
control
order
progress
cover

[options]
control: mode prove
order: mode prove
progress: mode prove
cover: mode cover
timeout 900
control: depth 2
order: depth 2
progress: depth 6
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -DPAC_SMALL --top pac_result_rob_formal pac_pkg.sv pac_rr_arbiter.sv pac_ram_1r1w.sv pac_result_rob.sv pac_result_rob_formal.sv
prep -top pac_result_rob_formal
control: chformal -remove c:*a_order_* c:*i_data_* c:*a_service*
order: chformal -assert2assume c:a_* c:*.a_* c:i_* c:*.i_* %u %u %u c:*a_order_* c:*i_data_* c:*a_service* %u %u %d
order: chformal -remove c:*a_service*
progress: chformal -assert2assume c:a_* c:*.a_* c:i_* c:*.i_* %u %u %u c:*a_order_* c:*i_data_* c:*a_service* %u %u %d
progress: chformal -remove c:*a_order_* c:*i_data_*
cover: chformal -assert -remove
memory_map
opt -fast

[files]
rtl/pac_pkg.sv
rtl/common/pac_rr_arbiter.sv
rtl/common/pac_ram_1r1w.sv
rtl/pac_result_rob.sv
formal/pac_result_rob_formal.sv
