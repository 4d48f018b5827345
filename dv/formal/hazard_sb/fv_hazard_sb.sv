// Formal harness: the scoreboard at 4 banks x 4 words with a short pipeline.
module fv_hazard_sb
  import lbv_pkg::*;
#(
    parameter int unsigned Banks = 4,
    parameter int unsigned SlotWords = 4,
    parameter int unsigned Latency = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        new_valid,
    input logic                        new_two,
    input bank_addr_t [1:0][Banks-1:0] new_addr
);

  typedef bank_addr_t [Banks-1:0] record_t;

  function automatic logic overlap(input record_t first, input record_t second);
    logic hit;
    hit = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      hit |= first[b].valid && second[b].valid && (first[b].word == second[b].word);
    end
    return hit;
  endfunction

  function automatic logic names(input record_t record, input int bank, input int word);
    return record[bank].valid && (int'(record[bank].word) == word);
  endfunction

  // RESET ONCE AT THE START
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // LEGAL GROUPS
  always @(*) begin
    for (int r = 0; r < 2; r++) begin
      for (int b = 0; b < Banks; b++) begin
        assume (int'(new_addr[r][b].word) < SlotWords);
      end
    end
    assume (!overlap(new_addr[0], new_addr[1]));
    if (!new_two) begin
      for (int b = 0; b < Banks; b++) assume (!new_addr[1][b].valid);
    end
  end

  // ISSUE MODEL
  // One group waits at the head; a two-record group issues its records in consecutive cycles.
  logic head_valid_q;
  logic head_two_q;
  record_t [1:0] head_addr_q;
  logic second_q;
  logic out_valid_q;
  record_t out_addr_q;
  logic check_valid;
  logic sb_clear;

  assign check_valid = head_valid_q && !second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_two_q   <= 1'b0;
      second_q     <= 1'b0;
      out_valid_q  <= 1'b0;
      head_addr_q  <= '0;
      out_addr_q   <= '0;
    end else begin
      logic head_free;
      head_free = !head_valid_q;
      out_valid_q <= 1'b0;
      if (second_q) begin
        out_valid_q <= 1'b1;
        out_addr_q  <= head_addr_q[1];
        second_q    <= 1'b0;
        head_free = 1'b1;
      end else if (check_valid && sb_clear) begin
        out_valid_q <= 1'b1;
        out_addr_q  <= head_addr_q[0];
        if (head_two_q) second_q <= 1'b1;
        else head_free = 1'b1;
      end
      if (head_free) begin
        head_valid_q <= new_valid;
        head_two_q   <= new_two;
        head_addr_q  <= new_addr;
      end
    end
  end

  // PIPELINE MODEL
  // pipe_q[k] holds the record issued k + 1 cycles ago; the write stage is the last entry.
  logic [Latency-1:0] pipe_valid_q;
  record_t [Latency-1:0] pipe_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_addr_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[Latency-2:0], out_valid_q};
      pipe_addr_q  <= {pipe_addr_q[Latency-2:0], out_addr_q};
    end
  end

  lbv_hazard_sb #(
      .SlotWords(SlotWords),
      .Banks    (Banks),
      .Latency  (Latency)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .gs_sb_check_valid(check_valid),
      .gs_sb_check_addr (head_addr_q),
      .sb_gs_clear      (sb_clear),
      .gs_sb_issue_valid(out_valid_q),
      .gs_sb_issue_addr (out_addr_q),
      .eng_sb_wr_valid  (pipe_valid_q[Latency-1]),
      .eng_sb_wr_addr   (pipe_addr_q[Latency-1])
  );

  // EXPECTED VALUES FROM THE PIPELINE MODEL
  logic stale_read;
  logic clear_expected;
  logic [Banks-1:0][SlotWords-1:0] in_flight;

  always @(*) begin
    stale_read = 1'b0;
    for (int k = 0; k < Latency - 1; k++) begin
      stale_read |= out_valid_q && pipe_valid_q[k] && overlap(out_addr_q, pipe_addr_q[k]);
    end
    clear_expected = 1'b1;
    for (int r = 0; r < 2; r++) begin
      if (out_valid_q && overlap(head_addr_q[r], out_addr_q)) clear_expected = 1'b0;
      for (int k = 0; k < Latency - 2; k++) begin
        if (pipe_valid_q[k] && overlap(head_addr_q[r], pipe_addr_q[k])) clear_expected = 1'b0;
      end
    end
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        in_flight[b][w] = 1'b0;
        for (int k = 0; k < Latency; k++) begin
          in_flight[b][w] |= pipe_valid_q[k] && names(pipe_addr_q[k], b, w);
        end
      end
    end
  end

  // AGE OF EVERY PENDING SLOT AND WAIT OF THE HEAD GROUP
  logic [Banks-1:0][SlotWords-1:0][3:0] age_q;
  logic [3:0] wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q  <= '0;
      wait_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < SlotWords; w++) begin
          if (u_dut.set_hit[b][w]) age_q[b][w] <= '0;
          else if (u_dut.pending_q[b][w] && (age_q[b][w] != 4'hf))
            age_q[b][w] <= age_q[b][w] + 1'b1;
        end
      end
      if (check_valid && !sb_clear) begin
        if (wait_q != 4'hf) wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end
  end

  // PROPERTIES
  logic set_twice;
  logic age_over;

  always @(*) begin
    set_twice = |(u_dut.set_hit & u_dut.pending_q & ~u_dut.wr_hit);
    age_over  = 1'b0;
    for (int b = 0; b < Banks; b++) begin
      for (int w = 0; w < SlotWords; w++) begin
        age_over |= u_dut.pending_q[b][w] && (age_q[b][w] >= 4'(Latency));
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      // no record reads a slot whose write is still in flight
      assert (!stale_read);
      // a group is released exactly when its last write is in the next cycle or earlier
      if (check_valid) assert (sb_clear == clear_expected);
      assert (!sb_clear || check_valid);
      // nothing is set twice
      assert (!set_twice);
      // a slot is pending exactly while a write to it is in flight
      assert (u_dut.pending_q == in_flight);
      // every pending slot clears within Latency cycles
      assert (!age_over);
      // no deadlock: a group waits at most Latency - 1 cycles
      assert (wait_q < 4'(Latency));
      // reachability
      cover (check_valid && sb_clear && (wait_q == 4'(Latency - 1)));
      cover (|(u_dut.set_hit & u_dut.pending_q & u_dut.wr_hit));
      cover (check_valid && head_two_q && sb_clear && (wait_q != 0));
    end
  end

endmodule
