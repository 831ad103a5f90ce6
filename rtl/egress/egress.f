rtl/egress/blr_egress_credit.sv
rtl/egress/blr_egress.sv
