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
  // Two groups wait in order: the head and the group after it. A two-record group issues its
  // records in consecutive cycles. As in the graph store, the group of the next cycle's check
  // is looked up one cycle early: the group after the head once the head's last record
  // leaves, the head otherwise.
  logic [1:0] queue_valid_q;
  logic [1:0] queue_two_q;
  logic [1:0] queue_seen_q;  // in the queue in the cycle before
  record_t [1:0][1:0] queue_addr_q;
  logic second_q;
  logic out_valid_q;
  record_t out_addr_q;
  logic check_valid;
  logic sb_clear;
  logic pop;
  logic ahead_valid;
  record_t [1:0] ahead_addr;
  logic next_valid;
  record_t next_addr;

  assign check_valid = queue_valid_q[0] && !second_q;
  assign pop = second_q || (check_valid && sb_clear);
  assign next_valid = pop;
  assign next_addr = second_q ? queue_addr_q[0][1] : queue_addr_q[0][0];

  always @(*) begin
    if (pop) begin
      ahead_valid = queue_valid_q[1] && !(!second_q && queue_two_q[0]);
      ahead_addr  = queue_addr_q[1];
    end else begin
      ahead_valid = queue_valid_q[0];
      ahead_addr  = queue_addr_q[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
      queue_two_q   <= '0;
      queue_seen_q  <= '0;
      queue_addr_q  <= '0;
      second_q      <= 1'b0;
      out_valid_q   <= 1'b0;
      out_addr_q    <= '0;
    end else begin
      logic [1:0] valid;
      logic [1:0] two;
      logic [1:0] seen;
      record_t [1:0][1:0] addr;
      logic done;
      valid = queue_valid_q;
      two   = queue_two_q;
      seen  = 2'b11;
      addr  = queue_addr_q;
      done  = 1'b0;
      out_valid_q <= pop;
      out_addr_q  <= next_addr;
      if (second_q) begin
        second_q <= 1'b0;
        done = 1'b1;
      end else if (check_valid && sb_clear) begin
        if (queue_two_q[0]) second_q <= 1'b1;
        else done = 1'b1;
      end
      if (done) begin
        valid = {1'b0, valid[1]};
        two   = {1'b0, two[1]};
        addr  = {addr[1], addr[1]};
      end
      if (new_valid && !valid[1]) begin
        if (!valid[0]) begin
          valid[0] = 1'b1;
          two[0]   = new_two;
          seen[0]  = 1'b0;
          addr[0]  = new_addr;
        end else begin
          valid[1] = 1'b1;
          two[1]   = new_two;
          seen[1]  = 1'b0;
          addr[1]  = new_addr;
        end
      end
      queue_valid_q <= valid;
      queue_two_q   <= two;
      queue_seen_q  <= seen;
      queue_addr_q  <= addr;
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

  logic [1:0] wr_ahead_valid;
  record_t [1:0] wr_ahead_addr;

  assign wr_ahead_valid = {pipe_valid_q[Latency-3], pipe_valid_q[Latency-2]};
  assign wr_ahead_addr  = {pipe_addr_q[Latency-3], pipe_addr_q[Latency-2]};

  lbv_hazard_sb #(
      .SlotWords(SlotWords),
      .Banks    (Banks),
      .Latency  (Latency)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .gs_sb_ahead_valid (ahead_valid),
      .gs_sb_ahead_addr  (ahead_addr),
      .gs_sb_next_valid  (next_valid),
      .gs_sb_next_addr   (next_addr),
      .gs_sb_check_valid (check_valid),
      .sb_gs_clear       (sb_clear),
      .gs_sb_issue_valid (out_valid_q),
      .gs_sb_issue_addr  (out_addr_q),
      .eng_sb_wr_valid   (pipe_valid_q[Latency-1]),
      .eng_sb_wr_addr    (pipe_addr_q[Latency-1]),
      .eng_sb_ahead_valid(wr_ahead_valid),
      .eng_sb_ahead_addr (wr_ahead_addr)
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
      if (out_valid_q && overlap(queue_addr_q[0][r], out_addr_q)) clear_expected = 1'b0;
      for (int k = 0; k < Latency - 2; k++) begin
        if (pipe_valid_q[k] && overlap(queue_addr_q[0][r], pipe_addr_q[k])) clear_expected = 1'b0;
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
      // a group looked up in the cycle before is released exactly when its last write is in
      // the next cycle or earlier, and a group new to the queue waits one cycle
      if (check_valid && queue_seen_q[0]) assert (sb_clear == clear_expected);
      if (check_valid && !queue_seen_q[0]) assert (!sb_clear);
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
      cover (check_valid && queue_two_q[0] && sb_clear && (wait_q != 0));
      cover (check_valid && sb_clear && $past(check_valid && sb_clear && !queue_two_q[0]));
    end
  end

endmodule
