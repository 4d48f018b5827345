rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_cnp.sv
rtl/lbv_osd_rows.sv
rtl/checkers/lbv_cnp_chk.sv
rtl/checkers/lbv_osd_rows_chk.sv
dv/unit/cnp/tb_osd_rows.sv
dv/unit/cnp/tb_cnp.sv
