// Single-port RAM wrapper with registered read data.
module lbv_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wr_data,
    output logic [Width-1:0] rd_data
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (en && wr) begin
      mem[addr] <= wr_data;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !wr) begin
      rd_data <= mem[addr];
    end
  end

endmodule
