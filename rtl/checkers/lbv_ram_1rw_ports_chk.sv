// Assertions on the single-port RAM with split ports: a read never meets a write, and addresses stay in the array.
module lbv_ram_1rw_ports_chk #(
    parameter  int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic             clk,
    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic             rd_en,
    input logic [AddrW-1:0] rd_addr
);

  // The wrapper has no reset, so the enables are only checked once they are known.
  a_no_read_meets_write :
  assert property (@(posedge clk) !$isunknown(wr_en) && !$isunknown(rd_en) |-> !(wr_en && rd_en));

  a_write_in_range :
  assert property (@(posedge clk) (wr_en === 1'b1) |-> (32'(wr_addr) < Depth));

  a_read_in_range :
  assert property (@(posedge clk) (rd_en === 1'b1) |-> (32'(rd_addr) < Depth));

endmodule

bind lbv_ram_1rw_ports lbv_ram_1rw_ports_chk #(
    .Depth(Depth)
) u_ram_1rw_ports_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
