// Assertions for the prior generator: start and done handshake, fill half, prior range.
module lbv_prior_gen_chk
  import lbv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sch_pg_start_valid,
    input logic sch_pg_start_ready,
    input job_t sch_pg_start_job,
    input logic sch_pg_start_half,
    input logic pg_sch_done,
    input logic busy_q,
    input logic half_q,
    input logic eng_pg_rd_en,
    input logic eng_pg_rd_half,
    input logic fill_valid,
    input llr_t [PriorLanes-1:0] prior,
    input logic pg_regs_parity_valid
);

  assert property (@(posedge clk) disable iff (!rst_n)
                   sch_pg_start_valid && !sch_pg_start_ready |=>
                   sch_pg_start_valid && $stable(
      sch_pg_start_job
  ) && $stable(
      sch_pg_start_half
  ))
  else $error("prior start withdrawn or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) pg_sch_done |=> !pg_sch_done)
  else $error("done wider than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) pg_sch_done |-> !busy_q)
  else $error("done while a job is still running");

  assert property (@(posedge clk) disable iff (!rst_n) sch_pg_start_valid && !busy_q |-> sch_pg_start_ready)
  else $error("idle generator refused a start");

  // The engine never sweeps the half that is being filled.
  assert property (@(posedge clk) disable iff (!rst_n) busy_q && eng_pg_rd_en |-> eng_pg_rd_half != half_q)
  else $error("read of the half being filled");

  assert property (@(posedge clk) disable iff (!rst_n) pg_regs_parity_valid |-> busy_q)
  else $error("parity report outside a job");

  for (genvar l = 0; l < PriorLanes; l++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> prior[l] != -8'sd128)
    else $error("prior of lane %0d outside the LLR range", l);
  end : g_lane

endmodule

bind lbv_prior_gen lbv_prior_gen_chk u_prior_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_pg_start_valid(sch_pg_start_valid),
    .sch_pg_start_ready(sch_pg_start_ready),
    .sch_pg_start_job(sch_pg_start_job),
    .sch_pg_start_half(sch_pg_start_half),
    .pg_sch_done(pg_sch_done),
    .busy_q(busy_q),
    .half_q(half_q),
    .eng_pg_rd_en(eng_pg_rd_en),
    .eng_pg_rd_half(eng_pg_rd_half),
    .fill_valid(stage_valid_q[Stages]),
    .prior(prior),
    .pg_regs_parity_valid(pg_regs_parity_valid)
);
