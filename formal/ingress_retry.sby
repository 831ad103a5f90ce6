[tasks]
nodes4
nodes4_freed

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
nodes4: read_slang -DBLR_NO_SVA -DBLR_FORMAL -DBLR_NODE_W=2 --top blr_ingress_retry_formal blr_pkg.sv blr_rr_arb.sv blr_prio_enc.sv blr_onehot_to_bin.sv blr_ingress_retry.sv blr_ingress_retry_check.sv blr_ingress_retry_formal.sv
nodes4_freed: read_slang -DBLR_NO_SVA -DBLR_FORMAL -DBLR_NODE_W=2 --top blr_ingress_retry_formal -G TRACKERS_FREED=1 blr_pkg.sv blr_rr_arb.sv blr_prio_enc.sv blr_onehot_to_bin.sv blr_ingress_retry.sv blr_ingress_retry_check.sv blr_ingress_retry_formal.sv
prep -top blr_ingress_retry_formal

[files]
rtl/include/blr_assert.svh
rtl/pkg/blr_pkg.sv
rtl/common/blr_rr_arb.sv
rtl/common/blr_prio_enc.sv
rtl/common/blr_onehot_to_bin.sv
rtl/ingress/blr_ingress_retry.sv
formal/blr_check.svh
formal/blr_ingress_retry_check.sv
formal/blr_ingress_retry_formal.sv
