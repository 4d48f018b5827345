rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_ram_1rw.sv
rtl/lbv_hazard_sb.sv
rtl/lbv_graph_store_pool.sv
rtl/lbv_graph_store_load.sv
rtl/lbv_graph_store_seq.sv
rtl/lbv_graph_store_issue.sv
rtl/lbv_graph_store.sv
rtl/checkers/lbv_hazard_sb_chk.sv
rtl/checkers/lbv_graph_store_chk.sv
dv/unit/graph_store/tb_graph_store.sv
