rtl/pkg/blr_pkg.sv
rtl/common/blr_ram_pkg.sv
rtl/common/blr_secded_pkg.sv
rtl/common/blr_ram_sp_macro.sv
rtl/common/blr_ram_1r1w_macro.sv
rtl/common/blr_ram_sp.sv
rtl/common/blr_ram_1r1w.sv
rtl/common/blr_clock_gate.sv
rtl/common/blr_reset_sync.sv
rtl/common/blr_fifo.sv
rtl/common/blr_onehot_to_bin.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_rr_arb.sv
rtl/common/blr_secded_enc.sv
rtl/common/blr_secded_dec.sv
rtl/common/blr_secded72_enc.sv
rtl/common/blr_secded72_dec.sv
rtl/common/blr_tag_ecc_enc.sv
rtl/common/blr_tag_ecc_dec.sv
rtl/common/blr_sf_ecc_enc.sv
rtl/common/blr_sf_ecc_dec.sv
rtl/power/blr_power_ctrl.sv
rtl/ingress/blr_ingress_credit.sv
rtl/ingress/blr_ingress_node_lookup.sv
rtl/ingress/blr_ingress_retry.sv
rtl/ingress/blr_ingress_req.sv
rtl/ingress/blr_ingress_rsp.sv
rtl/ingress/blr_ingress_dat.sv
rtl/ingress/blr_ingress.sv
rtl/egress/blr_egress_credit.sv
rtl/egress/blr_egress.sv
rtl/regs/blr_regs_err_log.sv
rtl/regs/blr_regs_events.sv
rtl/regs/blr_regs.sv
rtl/tracker/blr_tracker_pkg.sv
rtl/tracker/blr_tracker_sched.sv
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
rtl/tagpipe/blr_tag_pipe_pkg.sv
rtl/tagpipe/blr_tag_rrip_pick.sv
rtl/tagpipe/blr_tag_pipe_lookup.sv
rtl/tagpipe/blr_tag_pipe_decide.sv
rtl/tagpipe/blr_tag_pipe.sv
rtl/partition/blr_partition.sv
rtl/snoop/blr_snoop_issue.sv
rtl/snoop/blr_snoop_collect.sv
rtl/snoop/blr_snoop_engine.sv
rtl/data/blr_data_bank_queue.sv
rtl/data/blr_data_bank.sv
rtl/data/blr_data_array.sv
rtl/dbuf/blr_dbuf_bank.sv
rtl/dbuf/blr_dbuf.sv
rtl/memport/blr_mem_wbb.sv
rtl/memport/blr_mem_rd.sv
rtl/memport/blr_mem_wr.sv
rtl/memport/blr_mem_port.sv
rtl/maint/blr_maint.sv
rtl/top/blr_slice.sv
