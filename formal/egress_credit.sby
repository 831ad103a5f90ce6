[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DBLR_NO_SVA -DBLR_FORMAL --top blr_egress_credit_formal blr_pkg.sv blr_egress_credit.sv blr_egress_credit_check.sv blr_egress_credit_formal.sv
prep -top blr_egress_credit_formal

[files]
rtl/include/blr_assert.svh
rtl/pkg/blr_pkg.sv
rtl/egress/blr_egress_credit.sv
formal/blr_check.svh
formal/blr_egress_credit_check.sv
formal/blr_egress_credit_formal.sv
