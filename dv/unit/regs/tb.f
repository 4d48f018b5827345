rtl/lbv_pkg.sv
rtl/lbv_regs_tables.sv
rtl/lbv_desc_queue.sv
rtl/lbv_regs.sv
rtl/checkers/lbv_regs_chk.sv
rtl/checkers/lbv_regs_tables_chk.sv
rtl/checkers/lbv_desc_queue_chk.sv
dv/unit/regs/tb_regs.sv
