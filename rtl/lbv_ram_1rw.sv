// Single-port RAM wrapper with registered read data.
module lbv_ram_1rw #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             wr,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wr_data,
    output logic [Width-1:0] rd_data
);

  // Arrays over 4,096 bits map to the platform's macros in the ASAP7 flow.
  // Smaller arrays stay flops, as the flow requires.
`ifdef LBV_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Depth * Width) > MaxFlopBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef LBV_ASAP7_MACROS
    lbv_ram_1rw_macro #(
        .Depth(Depth),
        .Width(Width)
    ) u_macro (
        .clk    (clk),
        .en     (en),
        .wr     (wr),
        .addr   (addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
`endif
  end else begin : g_flops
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
  end

endmodule
