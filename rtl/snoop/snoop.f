rtl/snoop/blr_snoop_issue.sv
rtl/snoop/blr_snoop_collect.sv
rtl/snoop/blr_snoop_engine.sv
