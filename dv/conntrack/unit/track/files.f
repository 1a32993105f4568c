rtl/conntrack/pac_ct_pkg.sv
rtl/conntrack/pac_ct_age.sv
rtl/conntrack/pac_ct_stash.sv
rtl/conntrack/pac_ct_track_tcp.sv
rtl/conntrack/pac_ct_track_view.sv
rtl/conntrack/pac_ct_track_decide.sv
rtl/conntrack/pac_ct_result_queue.sv
rtl/conntrack/pac_ct_track.sv
rtl/conntrack/checkers/pac_ct_stash_checker.sv
rtl/conntrack/checkers/pac_ct_track_checker.sv
dv/conntrack/unit/track/tb_ct_track.sv
