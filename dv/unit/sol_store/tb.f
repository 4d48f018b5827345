rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_sol_store.sv
rtl/checkers/lbv_sol_store_chk.sv
dv/unit/sol_store/tb_sol_store.sv
