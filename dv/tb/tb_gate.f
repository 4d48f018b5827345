+define+TB_NETLIST
+incdir+dv/tb
rtl/lbv_pkg.sv
-f dv/asap7/macros.f
dv/tb/tb_axis_if.sv
dv/tb/tb_axil_if.sv
dv/tb/tb_axi_rd_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_top.sv
dv/tb/tb_xcheck.sv
