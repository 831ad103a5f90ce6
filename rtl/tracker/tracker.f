rtl/tracker/blr_tracker_pkg.sv
rtl/tracker/blr_tracker_sched.sv
rtl/tracker/blr_tracker_id_decode.sv
rtl/tracker/blr_tracker_entry.sv
rtl/tracker/blr_tracker_bi_entry.sv
rtl/tracker/blr_tracker_bi_table.sv
rtl/tracker/blr_tracker_chain.sv
rtl/tracker/blr_tracker_alloc.sv
rtl/tracker/blr_tracker_pick.sv
rtl/tracker/blr_tracker_busy_way.sv
rtl/tracker/blr_tracker_resp.sv
rtl/tracker/blr_tracker_write.sv
rtl/tracker/blr_tracker_table.sv
