rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_sched.sv
rtl/checkers/lbv_sched_chk.sv
dv/unit/sched/tb_sched.sv
