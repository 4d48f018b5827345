// Assertions on the commit unit: output handshakes, carry framing and walk queues.
module lbv_commit_chk
  import lbv_pkg::*;
#(
    parameter int unsigned SlotWords  = 160,
    parameter int unsigned CarryBeats = 24
) (
    input logic clk,
    input logic rst_n,

    input logic     sch_cmt_start_valid,
    input logic     sch_cmt_start_ready,
    input job_t     sch_cmt_start_job,
    input dec_sum_t sch_cmt_start_sum,
    input logic     cmt_sch_done,

    input logic             cmt_sol_rd_en,
    input logic [WordW-1:0] cmt_sol_rd_word,

    input logic   cmt_ing_carry_valid,
    input logic   cmt_ing_carry_ready,
    input carry_t cmt_ing_carry,

    input logic        m_axis_res_tvalid,
    input logic        m_axis_res_tready,
    input logic [63:0] m_axis_res_tdata,
    input logic        m_axis_res_tlast,

    // internal state
    input logic                          walk_carry_valid,
    input logic [$clog2(CarryBeats)-1:0] carry_slot,
    input logic                          idle,
    input logic                          carrying,
    input logic [                   2:0] word_count,
    input logic [                   2:0] column_count,
    input logic [                   1:0] out_count,
    input logic                          out_push
);

  // Checking starts on the first edge after reset, so that the asynchronous
  // reset is never sampled on the clock.
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // HANDSHAKES
  a_result_hold :
  assert property (@(posedge clk) disable iff (!live)
                   m_axis_res_tvalid && !m_axis_res_tready |=>
                   m_axis_res_tvalid && $stable(
      m_axis_res_tdata
  ) && $stable(
      m_axis_res_tlast
  ));

  a_carry_hold :
  assert property (@(posedge clk) disable iff (!live)
                   cmt_ing_carry_valid && !cmt_ing_carry_ready |=>
                   cmt_ing_carry_valid && $stable(
      cmt_ing_carry
  ));

  a_start_hold :
  assert property (@(posedge clk) disable iff (!live)
                   sch_cmt_start_valid && !sch_cmt_start_ready |=>
                   sch_cmt_start_valid && $stable(
      sch_cmt_start_job
  ) && $stable(
      sch_cmt_start_sum
  ));

  // A window has at most one post-processor outcome, and only a solved one is converged.
  a_start_osd_outcome :
  assert property (@(posedge clk) disable iff (!live)
                   sch_cmt_start_valid |->
                   $onehot0({sch_cmt_start_sum.osd, sch_cmt_start_sum.osd_overflow,
                             sch_cmt_start_sum.osd_failed}) &&
                   (!sch_cmt_start_sum.osd || sch_cmt_start_sum.converged));

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!live) sch_cmt_start_ready |-> idle);

  // FRAMING
  logic last_fire_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fire_q <= 1'b0;
    end else begin
      last_fire_q <= m_axis_res_tvalid && m_axis_res_tready && m_axis_res_tlast;
    end
  end

  a_done_after_last_beat :
  assert property (@(posedge clk) disable iff (!live) cmt_sch_done == last_fire_q);

  a_carry_only_while_carrying :
  assert property (@(posedge clk) disable iff (!live) cmt_ing_carry_valid |-> carrying);

  a_carry_done_flags :
  assert property (@(posedge clk) disable iff (!live)
                   cmt_ing_carry_valid && cmt_ing_carry.only_done |-> cmt_ing_carry.done);

  // SOLUTION READS AND WALK QUEUES
  a_sol_in_range :
  assert property (@(posedge clk) disable iff (!live)
                   cmt_sol_rd_en |-> (32'(cmt_sol_rd_word) < SlotWords));

  // The carry buffer holds three target rounds of eight beats, and no slot past it is touched.
  a_carry_slot_in_range :
  assert property (@(posedge clk) disable iff (!live)
                   walk_carry_valid |-> (int'(carry_slot) < CarryBeats));

  a_word_queue :
  assert property (@(posedge clk) disable iff (!live) word_count <= 3'd4);

  a_column_queue :
  assert property (@(posedge clk) disable iff (!live) column_count <= 3'd4);

  a_out_queue :
  assert property (@(posedge clk) disable iff (!live) out_count <= 2'd2);

  a_out_push_room :
  assert property (@(posedge clk) disable iff (!live) out_push |-> out_count != 2'd2);

  a_out_valid_count :
  assert property (@(posedge clk) disable iff (!live) m_axis_res_tvalid == (out_count != '0));

endmodule

bind lbv_commit lbv_commit_chk #(
    .SlotWords (SlotWords),
    .CarryBeats(CarryBeats)
) u_commit_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sch_cmt_start_valid(sch_cmt_start_valid),
    .sch_cmt_start_ready(sch_cmt_start_ready),
    .sch_cmt_start_job  (sch_cmt_start_job),
    .sch_cmt_start_sum  (sch_cmt_start_sum),
    .cmt_sch_done       (cmt_sch_done),
    .cmt_sol_rd_en      (cmt_sol_rd_en),
    .cmt_sol_rd_word    (cmt_sol_rd_word),
    .cmt_ing_carry_valid(cmt_ing_carry_valid),
    .cmt_ing_carry_ready(cmt_ing_carry_ready),
    .cmt_ing_carry      (cmt_ing_carry),
    .m_axis_res_tvalid  (m_axis_res_tvalid),
    .m_axis_res_tready  (m_axis_res_tready),
    .m_axis_res_tdata   (m_axis_res_tdata),
    .m_axis_res_tlast   (m_axis_res_tlast),
    .walk_carry_valid   (walk_carry_valid),
    .carry_slot         (carry_slot),
    .idle               (state_q == 3'd0),
    .carrying           (state_q == 3'd2),
    .word_count         (u_walk.wq_count_q),
    .column_count       (u_walk.cq_count_q),
    .out_count          (out_count_q),
    .out_push           (out_load && beat_valid)
);
