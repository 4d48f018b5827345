rtl/lbv_ram_1r1w_macro.sv
rtl/lbv_ram_1rw_macro.sv
