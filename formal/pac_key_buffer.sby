[tasks]
lists
cover

[options]
lists: mode bmc
cover: mode cover
timeout 900
lists: depth 5
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DPAC_SMALL --top pac_key_buffer_formal pac_pkg.sv pac_ram_1r1w.sv pac_key_budget.sv pac_key_buffer.sv pac_key_buffer_formal.sv
prep -top pac_key_buffer_formal
lists: chformal -cover -remove
lists: chformal -assert -remove c:*i_*
cover: chformal -assert -remove
memory_map
opt -fast

[files]
rtl/pac_pkg.sv
rtl/common/pac_ram_1r1w.sv
rtl/pac_key_budget.sv
rtl/pac_key_buffer.sv
formal/pac_key_buffer_formal.sv
