rtl/common/lk_ram_1p.sv
rtl/common/lk_ram_2copy.sv
