// Every control output of the block is known once it has left reset.
module tb_xcheck (
    input logic        clk,
    input logic        block_in_reset,
    input logic        syn_tready,
    input logic        res_tvalid,
    input logic        res_tlast,
    input logic [63:0] res_tdata,
    input logic        axil_awready,
    input logic        axil_wready,
    input logic        axil_bvalid,
    input logic [ 1:0] axil_bresp,
    input logic        axil_arready,
    input logic        axil_rvalid,
    input logic [ 1:0] axil_rresp,
    input logic        axi_arvalid,
    input logic [31:0] axi_araddr,
    input logic [ 7:0] axi_arlen,
    input logic [ 2:0] axi_arsize,
    input logic [ 1:0] axi_arburst,
    input logic        axi_rready,
    input logic        irq
);

  // HANDSHAKES AND INTERRUPT
  logic [9:0] controls;
  assign controls = {
    syn_tready,
    res_tvalid,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_arvalid,
    axi_rready,
    irq
  };

  controls_known_a :
  assert property (@(posedge clk) !block_in_reset |-> !$isunknown(controls))
  else $error("control output unknown after reset: %b", controls);

  // CHANNEL FIELDS WHILE VALID
  result_known_a :
  assert property (@(posedge clk) !block_in_reset && res_tvalid |-> !$isunknown({res_tlast, res_tdata}))
  else $error("result beat unknown");

  write_response_known_a :
  assert property (@(posedge clk) !block_in_reset && axil_bvalid |-> !$isunknown(axil_bresp))
  else $error("register write response unknown");

  read_response_known_a :
  assert property (@(posedge clk) !block_in_reset && axil_rvalid |-> !$isunknown(axil_rresp))
  else $error("register read response unknown");

  read_request_known_a :
  assert property (@(posedge clk) !block_in_reset && axi_arvalid
                   |-> !$isunknown({axi_araddr, axi_arlen, axi_arsize, axi_arburst}))
  else $error("table read request unknown");

  // FIRST CYCLE OUT OF RESET
  logic reported_q = 1'b0;
  always @(posedge clk) begin
    if (!block_in_reset && !reported_q) begin
      reported_q <= 1'b1;
      $display("control outputs after reset: %b", controls);
    end
  end

endmodule

bind tb_top tb_xcheck u_xcheck (
    .clk           (clk),
    .block_in_reset(block_in_reset),
    .syn_tready    (syn_if.tready),
    .res_tvalid    (res_if.tvalid),
    .res_tlast     (res_if.tlast),
    .res_tdata     (res_if.tdata),
    .axil_awready  (axil_if.awready),
    .axil_wready   (axil_if.wready),
    .axil_bvalid   (axil_if.bvalid),
    .axil_bresp    (axil_if.bresp),
    .axil_arready  (axil_if.arready),
    .axil_rvalid   (axil_if.rvalid),
    .axil_rresp    (axil_if.rresp),
    .axi_arvalid   (axi_if.arvalid),
    .axi_araddr    (axi_if.araddr),
    .axi_arlen     (axi_if.arlen),
    .axi_arsize    (axi_if.arsize),
    .axi_arburst   (axi_if.arburst),
    .axi_rready    (axi_if.rready),
    .irq           (irq)
);
