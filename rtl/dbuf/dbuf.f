rtl/dbuf/blr_dbuf_bank.sv
rtl/dbuf/blr_dbuf.sv
