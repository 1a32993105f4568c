rtl/conntrack/pac_ct_pkg.sv
rtl/common/pac_reset_sync.sv
rtl/common/pac_skid_buffer.sv
rtl/common/pac_rr_arbiter.sv
rtl/common/pac_ram_sp.sv
rtl/conntrack/pac_ct_hash.sv
rtl/conntrack/pac_ct_ingress.sv
rtl/conntrack/pac_ct_sched.sv
rtl/conntrack/pac_ct_table.sv
rtl/conntrack/pac_ct_age.sv
rtl/conntrack/pac_ct_stash.sv
rtl/conntrack/pac_ct_track_tcp.sv
rtl/conntrack/pac_ct_track_view.sv
rtl/conntrack/pac_ct_track_decide.sv
rtl/conntrack/pac_ct_result_queue.sv
rtl/conntrack/pac_ct_track.sv
rtl/conntrack/pac_ct_cuckoo.sv
rtl/conntrack/pac_ct_aging.sv
rtl/conntrack/pac_ct_counters.sv
rtl/conntrack/pac_ct_regs.sv
rtl/conntrack/pac_ct_top.sv
