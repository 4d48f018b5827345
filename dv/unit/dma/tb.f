rtl/lbv_pkg.sv
rtl/lbv_dma.sv
rtl/checkers/lbv_dma_chk.sv
dv/unit/dma/tb_dma.sv
