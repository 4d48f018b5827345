rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_ram_1rw.sv
rtl/lbv_hazard_sb.sv
rtl/lbv_graph_store_pool.sv
rtl/lbv_graph_store_load.sv
rtl/lbv_graph_store_seq.sv
rtl/lbv_graph_store_issue.sv
rtl/lbv_graph_store.sv
rtl/lbv_cnp.sv
rtl/lbv_conv.sv
rtl/lbv_benes.sv
rtl/lbv_post_mem.sv
rtl/lbv_vnu_legs.sv
rtl/lbv_vnu_sweep.sv
rtl/lbv_vnu.sv
rtl/lbv_relay.sv
rtl/lbv_osd_rows.sv
rtl/lbv_osd.sv
rtl/lbv_bp_engine_ctl.sv
rtl/lbv_bp_engine_pipe.sv
rtl/lbv_bp_engine_report.sv
rtl/lbv_bp_engine.sv
rtl/checkers/lbv_benes_chk.sv
rtl/checkers/lbv_post_mem_chk.sv
rtl/checkers/lbv_relay_chk.sv
rtl/checkers/lbv_vnu_chk.sv
rtl/checkers/lbv_osd_rows_chk.sv
rtl/checkers/lbv_osd_chk.sv
rtl/checkers/lbv_bp_engine_chk.sv
rtl/checkers/lbv_bp_engine_pipe_chk.sv
dv/unit/engine/tb_engine.sv
