rtl/lbv_pkg.sv
rtl/lbv_benes.sv
rtl/checkers/lbv_benes_chk.sv
dv/unit/benes/tb_benes.sv
