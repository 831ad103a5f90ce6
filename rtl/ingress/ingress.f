rtl/ingress/blr_ingress_credit.sv
rtl/ingress/blr_ingress_node_lookup.sv
rtl/ingress/blr_ingress_retry.sv
rtl/ingress/blr_ingress_req.sv
rtl/ingress/blr_ingress_rsp.sv
rtl/ingress/blr_ingress_dat.sv
rtl/ingress/blr_ingress.sv
