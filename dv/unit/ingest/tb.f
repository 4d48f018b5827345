rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_ingest_parse.sv
rtl/lbv_ingest_window.sv
rtl/lbv_ingest_ring.sv
rtl/lbv_ingest_issue.sv
rtl/lbv_ingest.sv
rtl/checkers/lbv_ingest_chk.sv
dv/unit/ingest/tb_ingest_pkg.sv
dv/unit/ingest/tb_ingest.sv
