rtl/top/blr_slice.sv
