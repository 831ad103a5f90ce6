-f rtl/common/common.f
-f rtl/dbuf/dbuf.f
dv/unit/dbuf/tb_dbuf.sv
