rtl/lbv_pkg.sv
rtl/lbv_conv.sv
rtl/checkers/lbv_conv_chk.sv
dv/unit/conv/tb_conv.sv
