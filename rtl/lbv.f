rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_ram_1rw.sv
rtl/lbv_ram_1rw_ports.sv
rtl/lbv_reset_sync.sv
rtl/lbv_dma.sv
rtl/lbv_regs_tables.sv
rtl/lbv_desc_queue.sv
rtl/lbv_regs.sv
rtl/lbv_ingest_parse.sv
rtl/lbv_ingest_ring.sv
rtl/lbv_ingest_window.sv
rtl/lbv_ingest_issue.sv
rtl/lbv_ingest.sv
rtl/lbv_sched.sv
rtl/lbv_boxplus.sv
rtl/lbv_prior_gen_lane.sv
rtl/lbv_prior_gen_sched.sv
rtl/lbv_prior_gen_mech.sv
rtl/lbv_prior_gen_buffer.sv
rtl/lbv_prior_gen.sv
rtl/lbv_hazard_sb.sv
rtl/lbv_graph_store_seq.sv
rtl/lbv_graph_store_issue.sv
rtl/lbv_graph_store_load.sv
rtl/lbv_graph_store_pool.sv
rtl/lbv_graph_store.sv
rtl/lbv_benes.sv
rtl/lbv_cnp.sv
rtl/lbv_conv.sv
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
rtl/lbv_sol_store.sv
rtl/lbv_commit_walk.sv
rtl/lbv_commit.sv
rtl/lbv_top.sv
