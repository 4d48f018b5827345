// 128-port Benes network with three register stages, forward or mirrored.
module lbv_benes
  import lbv_pkg::*;
#(
    parameter int unsigned Width = PostW + 2,
    parameter bit Reverse = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            src_benes_valid,
    input  logic [BenesBits-1:0]            src_benes_ctl,
    input  logic [ NumBanks-1:0][Width-1:0] src_benes_data,
    output logic [ NumBanks-1:0][Width-1:0] benes_dst_data
);

  typedef logic [NumBanks-1:0][Width-1:0] port_vec_t;
  typedef logic [BenesSwitches-1:0] stage_ctl_t;

  localparam int unsigned LastStage = BenesStages - 1;  // 12
  localparam int unsigned MidStage = BankW - 1;  // 6, the two-port networks
  localparam int unsigned SplitA = 4;  // last stage before the first register
  localparam int unsigned SplitB = 8;  // last stage before the second register

  // Switch stage at position k of the data path. Positions up to MidStage take
  // adjacent port pairs and split the outputs into upper and lower halves of each
  // sub-network; later positions do the mirror image. The reverse network uses
  // the same shapes with the control stages taken in reverse order.
  function automatic port_vec_t switch_stage(input port_vec_t data, input stage_ctl_t crossed,
                                             input int unsigned position);
    port_vec_t   result;
    int unsigned depth;
    int unsigned block;
    int unsigned half;
    int unsigned sub;
    int unsigned local_sw;
    int unsigned base;
    depth  = (position <= MidStage) ? position : LastStage - position;
    block  = NumBanks >> depth;
    half   = block / 2;
    result = data;
    for (int unsigned sw = 0; sw < BenesSwitches; sw++) begin
      sub = sw / half;
      local_sw = sw % half;
      base = sub * block;
      if (position <= MidStage) begin
        result[base+local_sw] = crossed[sw] ? data[base+2*local_sw+1] : data[base+2*local_sw];
        result[base+half+local_sw] = crossed[sw] ? data[base+2*local_sw] : data[base+2*local_sw+1];
      end else begin
        result[base+2*local_sw]   = crossed[sw] ? data[base+half+local_sw] : data[base+local_sw];
        result[base+2*local_sw+1] = crossed[sw] ? data[base+local_sw] : data[base+half+local_sw];
      end
    end
    return result;
  endfunction

  // CONTROL PER POSITION
  stage_ctl_t [BenesStages-1:0] ctl_by_position;

  always_comb begin
    for (int unsigned k = 0; k < BenesStages; k++) begin
      ctl_by_position[k] = src_benes_ctl[(Reverse?LastStage-k : k)*BenesSwitches+:BenesSwitches];
    end
  end

  // VALID PIPELINE
  logic valid_s1;
  logic valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= src_benes_valid;
      valid_s2 <= valid_s1;
    end
  end

  // FIRST SEGMENT
  port_vec_t seg_a_out;
  port_vec_t data_s1;
  stage_ctl_t [SplitB-SplitA-1:0] ctl_b_s1;
  stage_ctl_t [LastStage-SplitB-1:0] ctl_c_s1;

  always_comb begin
    seg_a_out = src_benes_data;
    for (int unsigned k = 0; k <= SplitA; k++) begin
      seg_a_out = switch_stage(seg_a_out, ctl_by_position[k], k);
    end
  end

  always_ff @(posedge clk) begin
    if (src_benes_valid) begin
      data_s1  <= seg_a_out;
      ctl_b_s1 <= ctl_by_position[SplitB:SplitA+1];
      ctl_c_s1 <= ctl_by_position[LastStage:SplitB+1];
    end
  end

  // SECOND SEGMENT
  port_vec_t seg_b_out;
  port_vec_t data_s2;
  stage_ctl_t [LastStage-SplitB-1:0] ctl_c_s2;

  always_comb begin
    seg_b_out = data_s1;
    for (int unsigned k = SplitA + 1; k <= SplitB; k++) begin
      seg_b_out = switch_stage(seg_b_out, ctl_b_s1[k-SplitA-1], k);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      data_s2  <= seg_b_out;
      ctl_c_s2 <= ctl_c_s1;
    end
  end

  // THIRD SEGMENT
  port_vec_t seg_c_out;

  always_comb begin
    seg_c_out = data_s2;
    for (int unsigned k = SplitB + 1; k <= LastStage; k++) begin
      seg_c_out = switch_stage(seg_c_out, ctl_c_s2[k-SplitB-1], k);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      benes_dst_data <= seg_c_out;
    end
  end

endmodule
