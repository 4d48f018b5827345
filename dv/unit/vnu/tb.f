rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_post_mem.sv
rtl/lbv_vnu_legs.sv
rtl/lbv_vnu_sweep.sv
rtl/lbv_vnu.sv
rtl/checkers/lbv_post_mem_chk.sv
rtl/checkers/lbv_vnu_chk.sv
dv/unit/vnu/tb_vnu.sv
