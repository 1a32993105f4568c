[tasks]
order
progress
cover

[options]
order: mode bmc
progress: mode bmc
cover: mode cover
timeout 900
order: depth 9
progress: depth 9
cover: depth 12

[engines]
smtbmc yices

[script]
order: read_slang -DPAC_SMALL --top pac_result_rob_formal pac_pkg.sv pac_rr_arbiter.sv pac_ram_1r1w.sv pac_result_rob.sv pac_result_rob_formal.sv
progress: read_slang -DPAC_SMALL -G FullData=0 --top pac_result_rob_formal pac_pkg.sv pac_rr_arbiter.sv pac_ram_1r1w.sv pac_result_rob.sv pac_result_rob_formal.sv
cover: read_slang -DPAC_SMALL -G FullData=0 --top pac_result_rob_formal pac_pkg.sv pac_rr_arbiter.sv pac_ram_1r1w.sv pac_result_rob.sv pac_result_rob_formal.sv
prep -top pac_result_rob_formal
order: chformal -remove c:*a_service* c:*i_*
progress: chformal -assert -remove c:*i_*
cover: chformal -assert -remove
memory_map
opt -fast

[files]
rtl/pac_pkg.sv
rtl/common/pac_rr_arbiter.sv
rtl/common/pac_ram_1r1w.sv
rtl/pac_result_rob.sv
formal/pac_result_rob_formal.sv
