// Reset synchronizer: asynchronous assertion, release on the second clock edge.
module lbv_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync
);

  logic stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q    <= 1'b0;
      rst_n_sync <= 1'b0;
    end else begin
      stage_q    <= 1'b1;
      rst_n_sync <= stage_q;
    end
  end

endmodule
