[tasks]
grant
lemmas
steps
bound
cover

[options]
grant: mode prove
lemmas: mode prove
steps: mode prove
bound: mode prove
cover: mode cover
timeout 900
grant: depth 2
lemmas: depth 2
steps: depth 1
bound: depth 1
cover: depth 10

[engines]
smtbmc yices

[script]
grant: read_slang -DPAC_SMALL --top pac_pass_sched_formal pac_pkg.sv pac_pass_sched.sv pac_pass_sched_formal.sv
cover: read_slang -DPAC_SMALL --top pac_pass_sched_formal pac_pkg.sv pac_pass_sched.sv pac_pass_sched_formal.sv
lemmas: read_slang -DPAC_SMALL -G ControlIdle=1 --top pac_pass_sched_formal pac_pkg.sv pac_pass_sched.sv pac_pass_sched_formal.sv
steps: read_slang -DPAC_SMALL -G ControlIdle=1 --top pac_pass_sched_formal pac_pkg.sv pac_pass_sched.sv pac_pass_sched_formal.sv
bound: read_slang -DPAC_SMALL -G ControlIdle=1 --top pac_pass_sched_formal pac_pkg.sv pac_pass_sched.sv pac_pass_sched_formal.sv
prep -top pac_pass_sched_formal
grant: chformal -remove c:*a_service_bound* c:*i_credit_* c:*i_weight_held* c:*i_pointer_form* c:*i_window_* c:*i_wait_updates* c:*i_update_share* c:*step_*
lemmas: chformal -remove c:*a_* c:*i_window_* c:*i_wait_updates* c:*i_update_share* c:*step_*
steps: chformal -assert2assume c:*i_update_since* c:*i_update_wait* c:*i_credit_* c:*i_weight_held* c:*i_pointer_form* c:*i_control_idle*
steps: chformal -remove c:*a_* c:*i_window_* c:*i_wait_updates* c:*i_update_share*
bound: chformal -assert2assume c:*i_update_since* c:*i_update_wait* c:*i_credit_* c:*i_weight_held* c:*i_pointer_form* c:*i_control_idle* c:*step_*
bound: chformal -remove c:*a_update* c:*a_next* c:*a_first* c:*a_work*
cover: chformal -assert -remove

[files]
rtl/pac_pkg.sv
rtl/pac_pass_sched.sv
formal/pac_pass_sched_formal.sv
