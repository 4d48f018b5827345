rtl/lbv_pkg.sv
rtl/lbv_hazard_sb.sv
rtl/checkers/lbv_hazard_sb_chk.sv
dv/unit/hazard_sb/tb_hazard_sb.sv
