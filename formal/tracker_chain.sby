[tasks]
nodes4
nodes6_bmc

[options]
nodes4: mode prove
nodes6_bmc: mode bmc
nodes6_bmc: depth 6

[engines]
nodes4: abc pdr
nodes6_bmc: smtbmc bitwuzla

[script]
nodes4: read_slang -DBLR_NO_SVA -DBLR_FORMAL -DBLR_CHAIN_LEMMAS -DBLR_TRACKERS=3 -DBLR_BI_ENTRIES=1 --top blr_tracker_chain_formal blr_pkg.sv blr_tracker_pkg.sv blr_rr_arb.sv blr_prio_enc.sv blr_onehot_to_bin.sv blr_tracker_chain.sv blr_tracker_chain_check.sv blr_tracker_chain_formal.sv
nodes6_bmc: read_slang -DBLR_NO_SVA -DBLR_FORMAL -DBLR_TRACKERS=4 -DBLR_BI_ENTRIES=2 --top blr_tracker_chain_formal blr_pkg.sv blr_tracker_pkg.sv blr_rr_arb.sv blr_prio_enc.sv blr_onehot_to_bin.sv blr_tracker_chain.sv blr_tracker_chain_check.sv blr_tracker_chain_formal.sv
prep -top blr_tracker_chain_formal

[files]
rtl/include/blr_assert.svh
rtl/pkg/blr_pkg.sv
rtl/tracker/blr_tracker_pkg.sv
rtl/common/blr_rr_arb.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_onehot_to_bin.sv
rtl/tracker/blr_tracker_chain.sv
formal/blr_check.svh
formal/blr_tracker_chain_check.sv
formal/blr_tracker_chain_formal.sv
