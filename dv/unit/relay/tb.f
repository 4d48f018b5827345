rtl/lbv_pkg.sv
rtl/lbv_relay.sv
rtl/checkers/lbv_relay_chk.sv
dv/unit/relay/tb_relay.sv
