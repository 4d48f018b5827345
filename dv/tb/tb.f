+incdir+dv/tb
-f rtl/lbv.f
-f rtl/lbv_chk.f
+incdir+dv/tb
dv/tb/tb_axis_if.sv
dv/tb/tb_axil_if.sv
dv/tb/tb_axi_rd_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_top.sv
