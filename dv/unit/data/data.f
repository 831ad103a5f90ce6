-f rtl/common/common.f
-f rtl/data/data.f
dv/unit/data/tb_data_array.sv
