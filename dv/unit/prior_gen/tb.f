rtl/lbv_pkg.sv
rtl/lbv_ram_1r1w.sv
rtl/lbv_ram_1rw.sv
rtl/lbv_ram_1rw_ports.sv
rtl/checkers/lbv_ram_1rw_ports_chk.sv
rtl/lbv_boxplus.sv
rtl/lbv_prior_gen_lane.sv
rtl/lbv_prior_gen_sched.sv
rtl/lbv_prior_gen_mech.sv
rtl/lbv_prior_gen_buffer.sv
rtl/lbv_prior_gen.sv
rtl/checkers/lbv_prior_gen_chk.sv
dv/unit/prior_gen/tb_prior_gen.sv
