// Assertions for the prior generator: start and done handshake, fill half, prior range.
module lbv_prior_gen_chk
  import lbv_pkg::*;
#(
    parameter bit HasHeat = 1'b1
) (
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
    input logic pg_regs_parity_valid,
    input tbl_id_e pg_regs_parity_table,
    input logic read_valid,
    input logic read_half,
    input logic next_valid_q,
    input logic next_fill_q,
    input logic next_filled_q,
    input logic next_half_q,
    input logic next_take,
    input logic fill_start,
    input logic fill_busy,
    input logic fill_done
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

  assert property (@(posedge clk) disable iff (!rst_n)
                   pg_regs_parity_valid |-> pg_regs_parity_table inside {TblMech, TblSched,
                   TblSchedDir, TblPwl, TblHeat} && (HasHeat || pg_regs_parity_table != TblHeat))
  else $error("parity report names a table the generator does not hold");

  // SLOT FILL
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_start |-> busy_q && next_valid_q && next_fill_q && !fill_busy)
  else $error("slot fill started without a round waiting for it, or over another fill");

  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> fill_busy)
  else $error("fill done outside a fill");

  // The half being filled is never read, so rounds of the older schedule keep their slots. The
  // last group of the round before may still read it in the fill's first cycle, because the
  // fill writes its first slots five cycles later.
  logic fill_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_first_q <= 1'b0;
    end else begin
      fill_first_q <= fill_start;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_busy && !fill_first_q && read_valid |-> read_half != next_half_q)
  else $error("slot scratch half read while it is filled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   next_take && next_fill_q |-> next_filled_q || fill_done)
  else $error("round walked before its slot fill completed");

  assert property (@(posedge clk) disable iff (!rst_n) pg_sch_done |-> !fill_busy)
  else $error("done while a slot fill is running");

  for (genvar l = 0; l < PriorLanes; l++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> prior[l] != -8'sd128)
    else $error("prior of lane %0d outside the LLR range", l);
  end : g_lane

endmodule

bind lbv_prior_gen lbv_prior_gen_chk #(
    .HasHeat(HasHeat)
) u_prior_gen_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_pg_start_valid(sch_pg_start_valid),
    .sch_pg_start_ready(sch_pg_start_ready),
    .sch_pg_start_job(sch_pg_start_job),
    .sch_pg_start_half(sch_pg_start_half),
    .pg_sch_done(pg_sch_done),
    .busy_q(u_mech.busy_q),
    .half_q(mech_buffer_half),
    .eng_pg_rd_en(eng_pg_rd_en),
    .eng_pg_rd_half(eng_pg_rd_half),
    .fill_valid(mech_buffer_valid),
    .prior(lane_buffer_prior),
    .pg_regs_parity_valid(pg_regs_parity_valid),
    .pg_regs_parity_table(pg_regs_parity_table),
    .read_valid(u_sched.read_en_q),  // the scratch read itself, a cycle after mech_sched_rd_en
    .read_half(u_sched.read_half_q),
    .next_valid_q(u_mech.next_valid_q),
    .next_fill_q(u_mech.next_fill_q),
    .next_filled_q(u_mech.next_filled_q),
    .next_half_q(mech_sched_fill_half),
    .next_take(u_mech.next_take),
    .fill_start(mech_sched_fill_start),
    .fill_busy(sched_mech_fill_busy),
    .fill_done(sched_mech_fill_done)
);
