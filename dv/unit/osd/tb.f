rtl/lbv_pkg.sv
rtl/lbv_osd.sv
rtl/checkers/lbv_osd_chk.sv
dv/unit/osd/tb_osd.sv
