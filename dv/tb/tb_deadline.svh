  // DEADLINE STAMPS
  // A window's deadline counts from the cycle in which the syndrome port
  // takes the tlast beat of its last round. The model forms a window on that
  // very beat, so every window it forms there takes the beat's cycle. A
  // window formed without a beat (an abort) gets no stamp.
  longint unsigned stamp_clock = 0;
  longint unsigned window_tlast[int unsigned];
  int unsigned stamp_next[MaxCtxTb] = '{default: 0};

  // The count moves with a nonblocking update, so every process woken by an
  // edge reads the same value in it.
  always @(posedge clk) stamp_clock <= stamp_clock + 1;

  function automatic int unsigned window_key(int unsigned ctx, int unsigned seq);
    return (ctx << 16) | (seq & 'hFFFF);
  endfunction

  // Called before the model takes a beat with tlast_taken clear, and after a
  // tlast beat with it set
  function automatic void stamp_windows(bit tlast_taken);
    for (int unsigned ctx = 0; ctx < NumCtx; ctx++) begin
      int unsigned seq = lbvm_ctx_seq(ctx);
      while (stamp_next[ctx] != seq) begin
        if (tlast_taken) window_tlast[window_key(ctx, stamp_next[ctx])] = stamp_clock;
        else window_tlast.delete(window_key(ctx, stamp_next[ctx]));
        stamp_next[ctx] = (stamp_next[ctx] + 1) & 'hFFFF;
      end
    end
  endfunction

  function automatic void stamp_reset();
    window_tlast.delete();
    foreach (stamp_next[ctx]) stamp_next[ctx] = 0;
  endfunction

  function automatic bit window_stamped(int unsigned ctx, int unsigned seq);
    return window_tlast.exists(window_key(ctx, seq));
  endfunction

  function automatic bit [31:0] window_deadline(int unsigned ctx, int unsigned seq, int unsigned budget);
    if (!window_stamped(ctx, seq)) begin
      control.fail($sformatf("context %0d window %0d has no tlast stamp", ctx, seq));
      return '0;
    end
    return 32'(window_tlast[window_key(ctx, seq)]) + budget;
  endfunction

  // DEADLINE ORDER
  // Deadline a is earlier than b when (a - b) mod 2^32 is at least 2^31.
  typedef struct {
    int unsigned ctx;
    int unsigned seq;
    bit [31:0] deadline;
    int carry_from;  // index of the window whose carry it waits for, or -1
    int unsigned rank;  // place among the results, from 1
  } pick_window_t;

  function automatic bit deadline_earlier(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference = a - b;
    return difference[31];
  endfunction

  function automatic bit picked_before(pick_window_t a, pick_window_t b);
    return deadline_earlier(a.deadline, b.deadline) || (a.deadline == b.deadline && a.ctx < b.ctx);
  endfunction

  // Picks decided at the ports, over the run
  int unsigned order_compared;
  int unsigned order_ties;
  int unsigned order_near_lower;  // one cycle apart, the lower context earlier
  int unsigned order_near_higher;  // one cycle apart, the higher context earlier
  int unsigned order_against_context;
  int unsigned order_carry_heads;  // picks beside a head that may wait for its carry
  int unsigned order_carry_passed;  // of those, picks that passed an earlier deadline
  int unsigned order_no_earliest;  // picks among heads that have no earliest deadline

  // An earliest deadline exists only where every other deadline lies less
  // than 2^31 cycles after one of them. Heads whose modular order is a cycle
  // have none, and the pick among them is free.
  function automatic bit has_earliest(pick_window_t windows[$], int members[$]);
    foreach (members[e]) begin
      bit earliest = 1'b1;
      foreach (members[h])
        if (h != e && deadline_earlier(windows[members[h]].deadline, windows[members[e]].deadline)) earliest = 1'b0;
      if (earliest) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Replays the results of windows that all waited together as picks, and
  // checks each pick against the heads of the other contexts at that point.
  // A window whose carry may still be unapplied can go first only when it
  // is also the earliest, and may be passed by any window, because the ports
  // do not show when the carry is applied.
  function automatic void check_pick_order(string where, pick_window_t windows[$]);
    int order[$];
    bit picked[$];
    foreach (windows[i]) picked.push_back(1'b0);
    for (int unsigned rank = 1; rank <= windows.size(); rank++)
    foreach (windows[i]) if (windows[i].rank == rank) order.push_back(i);
    if (order.size() != windows.size()) begin
      control.fail($sformatf("%s: %0d of %0d windows have a result rank", where, order.size(),
                             windows.size()));
      return;
    end

    foreach (order[step]) begin
      int seen = order[step];
      int head[MaxCtxTb];
      int best = -1;
      int members[$];
      bit pick_ok;
      foreach (head[ctx]) head[ctx] = -1;

      // Heads of the contexts
      foreach (windows[i]) if (!picked[i] && head[windows[i].ctx] < 0) head[windows[i].ctx] = i;
      if (head[windows[seen].ctx] != seen)
        control.fail($sformatf("%s: context %0d window %0d left before window %0d of its context", where,
                               windows[seen].ctx, windows[seen].seq, windows[head[windows[seen].ctx]].seq));

      // Earliest head that surely does not wait for a carry
      members.push_back(seen);
      foreach (head[ctx]) begin
        if (head[ctx] < 0 || head[ctx] == seen || windows[head[ctx]].carry_from >= 0) continue;
        members.push_back(head[ctx]);
        if (best < 0 || picked_before(windows[head[ctx]], windows[best])) best = head[ctx];
      end
      pick_ok = best < 0 || picked_before(windows[seen], windows[best]);
      if (!has_earliest(windows, members)) begin
        order_no_earliest++;
        pick_ok = 1'b1;
      end
      if (!pick_ok)
        control.fail($sformatf(
                     "%s: result %0d is context %0d window %0d (deadline %0d), but context %0d window %0d (deadline %0d) is due first",
                     where, step + 1, windows[seen].ctx, windows[seen].seq, windows[seen].deadline,
                     windows[best].ctx, windows[best].seq, windows[best].deadline));

      // Picks the ports decide
      foreach (head[ctx]) begin
        bit [31:0] gap;
        int other = head[ctx];
        if (other < 0 || other == seen) continue;
        if (windows[other].carry_from >= 0) begin
          if (windows[seen].carry_from < 0) order_carry_heads++;
          if (windows[seen].carry_from < 0 && picked_before(windows[other], windows[seen])) order_carry_passed++;
          continue;
        end
        if (windows[seen].carry_from >= 0) continue;
        gap = windows[other].deadline - windows[seen].deadline;
        order_compared++;
        if (gap == 0) order_ties++;
        if (gap == 1 && windows[seen].ctx < windows[other].ctx) order_near_lower++;
        if (gap == 1 && windows[seen].ctx > windows[other].ctx) order_near_higher++;
        if (windows[seen].ctx > windows[other].ctx) order_against_context++;
      end
      picked[seen] = 1'b1;
    end
  endfunction

  // Rank of each window among the results since first_header
  function automatic void rank_results(string where, ref pick_window_t windows[$], input int unsigned first_header);
    foreach (windows[i]) begin
      windows[i].rank = 0;
      for (int unsigned h = first_header; h < relay_headers.size(); h++)
        if (32'(relay_headers[h][2:0]) == windows[i].ctx && 32'(relay_headers[h][63:48]) == windows[i].seq)
          windows[i].rank = h - first_header + 1;
      if (windows[i].rank == 0)
        control.fail($sformatf("%s: no result of context %0d window %0d", where, windows[i].ctx,
                               windows[i].seq));
    end
  endfunction

  function automatic void show_picks(string where, pick_window_t windows[$]);
    foreach (windows[i]) begin
      string carry = windows[i].carry_from >= 0 ? " after a carry" : "";
      $display("%s: context %0d window %0d, tlast in cycle %0d, deadline %0d%s, result %0d", where,
               windows[i].ctx, windows[i].seq, window_tlast[window_key(windows[i].ctx, windows[i].seq)],
               windows[i].deadline, carry, windows[i].rank);
    end
  endfunction

  function automatic void show_order_counts(string test);
    $display(
        "%s: %0d heads compared with the pick, %0d ties, %0d one cycle apart with the lower context earlier, %0d with the higher context earlier, %0d against context order, %0d carry heads passed (%0d with an earlier deadline), %0d picks without an earliest deadline",
        test, order_compared, order_ties, order_near_lower, order_near_higher, order_against_context,
        order_carry_heads, order_carry_passed, order_no_earliest);
  endfunction

  // TIMED BEATS
  // The beats before tlast go at once, and the tlast beat is first offered
  // in the cycle before the stamp target, so it is taken in the target
  // cycle unless tready is low then.
  task automatic send_tlast_at(tb_item packet, longint unsigned target);
    for (int unsigned b = 0; b + 1 < packet.data.size(); b++) syn_driver.send_beat(packet.data[b], 1'b0);
    while (stamp_clock + 1 < target) @(posedge clk);
    syn_driver.send_beat(packet.data[packet.data.size()-1], 1'b1);
  endtask

  function automatic tb_item round_packet(tb_item source, int unsigned round, bit first, bit final_round);
    tb_item packet = source.copy();
    packet.data[0] = hdr_with_round(packet.data[0] & ~64'h18, round);
    packet.data[0][3] = first;
    packet.data[0][4] = final_round;
    return packet;
  endfunction

  // EQUAL DEADLINES
  // Every context has its own budget, Spread cycles apart, and the testbench
  // places each window's last tlast at its planned deadline less the budget,
  // so deadlines can be set exactly. Each batch is formed while admission is
  // held and then released. In batch 0 every context's first windows share
  // one deadline and its second windows another, in batch 1 the contexts'
  // deadlines sit one cycle apart both ways, and batch 2 on draw offsets of
  // up to three cycles. From batch 2 on some contexts send an experiment of
  // two windows, whose second window waits for the carry of the first.
  class timed_packet;
    int unsigned ctx;
    tb_item lead[$];  // packets sent just before, untimed
    tb_item packet;
    longint unsigned target;
  endclass

  task automatic test_deadline_tie(tb_case test_case, tb_item stream[$]);
    localparam int unsigned Batches = 6;
    localparam int unsigned Spread = 32;
    localparam int unsigned BaseBudget = 50_000;
    localparam int unsigned Lead = 64;
    int unsigned spread_step[MaxCtxTb] = '{1, 3, 0, 2, 5, 7, 4, 6};
    int unsigned budget[MaxCtxTb];
    int unsigned max_budget = 0;
    int unsigned contexts[$];
    tb_item pool[MaxCtxTb][$];
    int unsigned pool_next[MaxCtxTb] = '{default: 0};
    int unsigned on_target = 0;
    int unsigned timed = 0;

    for (int ctx = 0; ctx < int'(NumCtx); ctx++) if (test_case.enabled(ctx)) contexts.push_back(ctx);
    if (contexts.size() < 2) $fatal(1, "deadline_tie: the case enables fewer than two contexts");
    foreach (contexts[k]) begin
      budget[contexts[k]] = BaseBudget + Spread * spread_step[k];
      if (budget[contexts[k]] > max_budget) max_budget = budget[contexts[k]];
    end
    load_tables(test_case);
    foreach (test_case.cfg_addr[i])
    foreach (contexts[k])
    if (test_case.cfg_addr[i] == ctx_reg(contexts[k], CtxBudget)) test_case.cfg_data[i] = budget[contexts[k]];
    apply_config(test_case);
    foreach (contexts[k]) $display("context %0d: budget %0d", contexts[k], budget[contexts[k]]);
    syn_driver.gap_percent = 0;

    foreach (stream[i]) if (stream[i].is_packet()) pool[stream[i].ctx()].push_back(stream[i]);
    foreach (contexts[k])
    if (pool[contexts[k]].size() == 0) $fatal(1, "deadline_tie: no round packet of context %0d", contexts[k]);

    for (int unsigned batch = 0; batch < Batches; batch++) begin
      timed_packet plan[$];
      pick_window_t windows[$];
      int unsigned offset[MaxCtxTb][2];
      bit two_windows[MaxCtxTb];
      int unsigned seq[MaxCtxTb];
      longint unsigned base;
      int unsigned first_header = relay_headers.size();
      longint unsigned since;
      bit formed;
      string where = $sformatf("deadline_tie batch %0d", batch);

      // Deadline offsets
      foreach (contexts[k]) begin
        int unsigned ctx = contexts[k];
        two_windows[ctx] = 0;
        case (batch)
          0: offset[ctx] = '{0, 2};
          1: begin
            offset[ctx][0] = k % 2 == 0 ? 1 : 0;
            offset[ctx][1] = offset[ctx][0] + 2;
          end
          default: begin
            two_windows[ctx] = batch == 2 ? k % 2 == 0 : test_random.chance(40);
            offset[ctx][0] = test_random.range(0, 3);
            offset[ctx][1] = offset[ctx][0] + (two_windows[ctx] ? 4 : 2) + test_random.range(0, 3);
          end
        endcase
      end

      struct_update_begin();
      foreach (contexts[k]) begin
        int unsigned value;
        host.read(ctx_reg(contexts[k], CtxSeq), value);
        seq[contexts[k]] = value[15:0];
      end

      // Send plan, ordered by the tlast cycles
      base = stamp_clock + Lead + max_budget;
      foreach (contexts[k]) begin
        int unsigned ctx = contexts[k];
        tb_item source[6];
        timed_packet first = new();
        timed_packet second = new();
        foreach (source[r]) begin
          source[r] = pool[ctx][pool_next[ctx]];
          pool_next[ctx] = (pool_next[ctx] + 1) % pool[ctx].size();
        end
        first.ctx = ctx;
        second.ctx = ctx;
        first.target = base + offset[ctx][0] - budget[ctx];
        second.target = base + offset[ctx][1] - budget[ctx];
        if (two_windows[ctx]) begin
          for (int unsigned r = 0; r < 3; r++) first.lead.push_back(round_packet(source[r], r, r == 0, 0));
          first.packet = round_packet(source[3], 3, 0, 0);
          second.lead.push_back(round_packet(source[4], 4, 0, 0));
          second.packet = round_packet(source[5], 5, 0, 1);
        end else begin
          first.packet  = round_packet(source[0], 0, 1, 1);
          second.packet = round_packet(source[1], 0, 1, 1);
        end
        plan.push_back(first);
        plan.push_back(second);
      end
      plan.sort with (item.target);

      foreach (plan[i]) begin
        foreach (plan[i].lead[j]) syn_driver.send_packet(plan[i].lead[j]);
        send_tlast_at(plan[i].packet, plan[i].target);
        timed++;
        if (stamp_clock == plan[i].target) on_target++;
        else
          $display("%s: context %0d tlast taken in cycle %0d, planned for %0d", where, plan[i].ctx,
                   stamp_clock, plan[i].target);
      end

      // Every window formed while admission is held
      since = control.cycle;
      formed = 0;
      while (!formed) begin
        formed = 1;
        foreach (contexts[k]) begin
          int unsigned value;
          host.read(ctx_reg(contexts[k], CtxSeq), value);
          if (value[15:0] != ((seq[contexts[k]] + 2) & 'hFFFF)) formed = 0;
        end
        if (control.cycle - since > stall_cycles) begin
          control.fail($sformatf("%s: the windows were not formed while admission was held", where));
          $fatal(1, "hang");
        end
      end
      repeat (200) @(posedge clk);
      if (relay_headers.size() != first_header) control.fail($sformatf("%s: a result left while admission was held", where));
      struct_update_end();
      wait_results(where);

      foreach (contexts[k]) begin
        int unsigned ctx = contexts[k];
        for (int unsigned w = 0; w < 2; w++) begin
          pick_window_t window;
          window.ctx = ctx;
          window.seq = (seq[ctx] + w) & 'hFFFF;
          window.deadline = window_deadline(ctx, window.seq, budget[ctx]);
          window.carry_from = two_windows[ctx] && w == 1 ? windows.size() - 1 : -1;
          windows.push_back(window);
        end
      end
      rank_results(where, windows, first_header);
      show_picks(where, windows);
      check_pick_order(where, windows);
    end

    show_order_counts("deadline_tie");
    $display("deadline_tie: %0d of %0d timed tlast beats taken in their planned cycle", on_target, timed);
    if (order_ties < 2) control.fail("deadline_tie: fewer than two picks between equal deadlines");
    if (order_near_lower == 0) control.fail("deadline_tie: no pick one cycle ahead of a higher context");
    if (order_near_higher == 0) control.fail("deadline_tie: no pick one cycle ahead of a lower context");
    if (order_carry_heads == 0) control.fail("deadline_tie: no pick beside a head that waits for its carry");
  endtask
