// Single-port RAM offered as a write port and a read port that never meet.
module lbv_ram_1rw_ports #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

  // The owner keeps every read off the cycles of its writes, and the checker asserts it. A read
  // that met a write would be dropped, because the write takes the port.
  logic             en;
  logic [AddrW-1:0] addr;

  assign en   = wr_en || rd_en;
  assign addr = wr_en ? wr_addr : rd_addr;

  lbv_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .en     (en),
      .wr     (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

endmodule
