rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_ram_1rw.sv
rtl/lbv_ram_1rw_ports.sv
rtl/checkers/lbv_ram_1rw_ports_chk.sv
rtl/lbv_sol_store.sv
rtl/lbv_commit_walk.sv
rtl/lbv_commit.sv
rtl/checkers/lbv_sol_store_chk.sv
rtl/checkers/lbv_commit_chk.sv
dv/unit/commit/tb_commit.sv
