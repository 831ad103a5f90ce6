[tasks]
slots8
slots16

[options]
mode prove

[engines]
abc pdr

[script]
slots8: read_slang -DBLR_NO_SVA -DBLR_FORMAL --top blr_ingress_credit_formal -G SLOTS=8 blr_ingress_credit.sv blr_ingress_credit_check.sv blr_ingress_credit_formal.sv
slots16: read_slang -DBLR_NO_SVA -DBLR_FORMAL --top blr_ingress_credit_formal -G SLOTS=16 blr_ingress_credit.sv blr_ingress_credit_check.sv blr_ingress_credit_formal.sv
prep -top blr_ingress_credit_formal

[files]
rtl/include/blr_assert.svh
rtl/ingress/blr_ingress_credit.sv
formal/blr_check.svh
formal/blr_ingress_credit_check.sv
formal/blr_ingress_credit_formal.sv
