rtl/partition/blr_partition.sv
