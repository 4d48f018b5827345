rtl/checkers/lbv_benes_chk.sv
rtl/checkers/lbv_bp_engine_chk.sv
rtl/checkers/lbv_bp_engine_pipe_chk.sv
rtl/checkers/lbv_cnp_chk.sv
rtl/checkers/lbv_commit_chk.sv
rtl/checkers/lbv_conv_chk.sv
rtl/checkers/lbv_desc_queue_chk.sv
rtl/checkers/lbv_dma_chk.sv
rtl/checkers/lbv_graph_store_chk.sv
rtl/checkers/lbv_hazard_sb_chk.sv
rtl/checkers/lbv_ingest_chk.sv
rtl/checkers/lbv_osd_chk.sv
rtl/checkers/lbv_osd_rows_chk.sv
rtl/checkers/lbv_post_mem_chk.sv
rtl/checkers/lbv_prior_gen_chk.sv
rtl/checkers/lbv_relay_chk.sv
rtl/checkers/lbv_regs_chk.sv
rtl/checkers/lbv_regs_tables_chk.sv
rtl/checkers/lbv_sched_chk.sv
rtl/checkers/lbv_sol_store_chk.sv
rtl/checkers/lbv_top_chk.sv
rtl/checkers/lbv_vnu_chk.sv
rtl/checkers/lbv_top_cov.sv
rtl/checkers/lbv_ram_1rw_ports_chk.sv
