rtl/data/blr_data_bank_queue.sv
rtl/data/blr_data_bank.sv
rtl/data/blr_data_array.sv
