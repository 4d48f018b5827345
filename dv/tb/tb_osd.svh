  // POST-PROCESSOR CHECKS
  // Header rules of the osd flags on every result, the OSD counters against
  // the results seen since the last reset, and H e = s on the committed
  // rounds of every converged window of a case that lists its window graphs.
  bit osd_override;
  int unsigned osd_value;

  longint unsigned osd_seen[3];  // osd, osd_overflow, osd_failed since the last reset
  longint unsigned osd_total[3];  // over the whole run
  longint unsigned osd_pairs_same;  // a context's window after one of its own, both post-processed
  longint unsigned osd_pairs_cross;  // results in a row of two contexts, both post-processed
  bit osd_last_ran[CtxLimit];
  bit osd_previous_ran;
  int osd_previous_ctx = -1;

  tb_osd_shape osd_shapes[string];
  tb_osd_experiment osd_experiments[CtxLimit][$];
  int unsigned osd_experiment_index[CtxLimit];
  bit osd_graph_on;
  longint unsigned osd_graph_windows;
  longint unsigned osd_graph_rows;
  longint unsigned osd_graph_unchecked;

  logic [63:0] osd_beats[$];

  function automatic string osd_flag_text(logic [63:0] header);
    return $sformatf("osd %b osd_overflow %b osd_failed %b", header[26], header[27], header[28]);
  endfunction

  // Rules that hold whatever the model says
  function automatic void osd_header_rules(logic [63:0] header);
    int unsigned flags = header[26] + header[27] + header[28];
    if (header[31:29] != 0)
      control.fail($sformatf("result header %h: reserved bits 31:29 set", header));
    if (flags > 1)
      control.fail($sformatf("result header %h: more than one of %s", header, osd_flag_text(header)));
    if (header[26] && !header[3])
      control.fail($sformatf("result header %h: osd set without converged", header));
    if ((header[27] || header[28]) && header[3])
      control.fail($sformatf("result header %h: %s with converged", header, osd_flag_text(header)));
    if (flags != 0 && (header[5] || header[6]))
      control.fail($sformatf("result header %h: %s on an aborted or stopped window", header,
                             osd_flag_text(header)));
  endfunction

  function automatic void osd_count(logic [63:0] header);
    int unsigned ctx = int'(header[2:0]);
    bit ran = header[26] || header[27] || header[28];
    for (int flag = 0; flag < 3; flag++) begin
      osd_seen[flag] += longint'(header[26+flag]);
      osd_total[flag] += longint'(header[26+flag]);
    end
    if (ran && osd_last_ran[ctx]) osd_pairs_same++;
    if (ran && osd_previous_ran && osd_previous_ctx != int'(ctx)) osd_pairs_cross++;
    osd_last_ran[ctx] = ran;
    osd_previous_ran = ran;
    osd_previous_ctx = int'(ctx);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      osd_seen = '{0, 0, 0};
      osd_beats.delete();
      osd_last_ran = '{default: 0};
      osd_previous_ran = 0;
      osd_previous_ctx = -1;
    end else if (res_if.tvalid && res_if.tready) begin
      osd_beats.push_back(res_if.tdata);
      if (res_if.tlast) begin
        osd_header_rules(osd_beats[0]);
        osd_count(osd_beats[0]);
        if (osd_graph_on) osd_graph_result(osd_beats);
        osd_beats.delete();
      end
    end
  end

  // WINDOW GRAPHS
  // graph.txt lists, for each window shape a case forms ("S rounds first
  // last"), its rows ("R round detector slots...") and the boundary entries
  // of its slots ("B slot round detector").
  function automatic string osd_shape_key(int unsigned rounds, bit first, bit last);
    return $sformatf("%0d %0d %0d", rounds, first, last);
  endfunction

  function automatic void osd_load_graph(string dir);
    int fd = $fopen({dir, "/graph.txt"}, "r");
    string line;
    tb_osd_shape shape;
    if (fd == 0) return;
    while ($fgets(line, fd)) begin
      int unsigned a;
      int unsigned b;
      int unsigned c;
      if (line.len() < 2 || line[0] == "#") continue;
      case (line[0])
        "S": begin
          if ($sscanf(line, "S %d %d %d", a, b, c) != 3) control.fail($sformatf("graph.txt: bad line '%s'", line));
          shape = new();
          osd_shapes[osd_shape_key(a, b != 0, c != 0)] = shape;
        end
        "R": begin
          int position = 2;
          int unsigned slot;
          if ($sscanf(line, "R %d %d", a, b) != 2 || shape == null) begin
            control.fail($sformatf("graph.txt: bad line '%s'", line));
            continue;
          end
          shape.row_round.push_back(a);
          shape.row_det.push_back(b);
          shape.row_start.push_back(shape.slots.size());
          // Slots follow the round and the detector
          for (int field = 0; field < 3; field++) begin
            while (position < line.len() && line[position] == " ") position++;
            if (field == 2) break;
            while (position < line.len() && line[position] != " ") position++;
          end
          while (position < line.len()) begin
            string token = "";
            while (position < line.len() && (line[position] == " " || line[position] == "\n")) position++;
            while (position < line.len() && line[position] != " " && line[position] != "\n") begin
              token = {token, string'(line[position])};
              position++;
            end
            if (token.len() == 0) break;
            slot = token.atoi();
            shape.slots.push_back(slot);
          end
          shape.row_len.push_back(shape.slots.size() - shape.row_start[$]);
        end
        "B": begin
          if ($sscanf(line, "B %d %d %d", a, b, c) != 3 || shape == null) begin
            control.fail($sformatf("graph.txt: bad line '%s'", line));
            continue;
          end
          shape.bnd_slot.push_back(a);
          shape.bnd_round.push_back(b);
          shape.bnd_det.push_back(c);
        end
        default: control.fail($sformatf("graph.txt: bad line '%s'", line));
      endcase
    end
    $fclose(fd);
    $display("graph.txt: %0d window shapes", osd_shapes.num());
  endfunction

  // Detectors of every experiment from the stream, round by round: each
  // round's measurements against those of the round before
  function automatic void osd_stream_detectors(tb_item stream[$]);
    logic [511:0] previous[CtxLimit];
    foreach (stream[i]) begin
      logic [511:0] measured = '0;
      int unsigned ctx;
      if (!stream[i].is_packet()) continue;
      ctx = stream[i].ctx();
      if (stream[i].first_round()) begin
        tb_osd_experiment experiment = new();
        osd_experiments[ctx].push_back(experiment);
        previous[ctx] = '0;
      end
      if (osd_experiments[ctx].size() == 0) continue;
      for (int b = 1; b < stream[i].data.size() && b <= 8; b++) measured[64*(b-1)+:64] = stream[i].data[b];
      osd_experiments[ctx][$].det.push_back(measured ^ previous[ctx]);
      osd_experiments[ctx][$].carry.push_back('0);
      previous[ctx] = measured;
    end
  endfunction

  function automatic bit osd_decision(ref logic [63:0] beats[$], input int unsigned slot);
    return beats[2+slot/64][slot%64];
  endfunction

  function automatic void osd_graph_result(ref logic [63:0] beats[$]);
    logic [63:0] header = beats[0];
    int unsigned ctx = int'(header[2:0]);
    int unsigned first_round = int'(header[47:32]);
    int unsigned commit = int'(header[25:20]);
    bit exp_last = header[19];
    int unsigned width;
    int unsigned cfg0;
    int unsigned decided = (beats.size() - 2) * 64;
    tb_osd_experiment experiment;
    tb_osd_shape shape;
    string key;

    if (osd_experiment_index[ctx] >= osd_experiments[ctx].size()) begin
      control.fail($sformatf("graph check: result %h of context %0d beyond its experiments", header, ctx));
      return;
    end
    experiment = osd_experiments[ctx][osd_experiment_index[ctx]];
    if (exp_last) osd_experiment_index[ctx]++;
    if (header[5] || header[4] || beats.size() <= 2) begin
      experiment.broken = 1;
      osd_graph_unchecked++;
      return;
    end
    void'(lbvm_reg_predict(ctx_reg(ctx, CtxCfg0), cfg0));
    width = (cfg0 >> 8) & 'hFF;
    key = osd_shape_key(exp_last ? commit : width, first_round == 0, exp_last);
    if (!osd_shapes.exists(key)) begin
      control.fail($sformatf("graph check: graph.txt has no window of shape %s", key));
      return;
    end
    shape = osd_shapes[key];

    if (header[3] && !experiment.broken) begin
      foreach (shape.row_round[r]) begin
        int unsigned round = first_round + shape.row_round[r];
        bit parity;
        if (shape.row_round[r] >= commit) continue;
        parity = experiment.det[round][shape.row_det[r]] ^ experiment.carry[round][shape.row_det[r]];
        for (int unsigned e = 0; e < shape.row_len[r]; e++) begin
          int unsigned slot = shape.slots[shape.row_start[r]+e];
          if (slot >= decided) begin
            control.fail($sformatf("graph check: row %0d of round %0d reads slot %0d past the %0d committed slots",
                                   shape.row_det[r], round, slot, decided));
            return;
          end
          parity ^= osd_decision(beats, slot);
        end
        if (parity)
          control.fail($sformatf("H e = s fails on converged result %h: round %0d detector %0d", header, round,
                                 shape.row_det[r]));
        osd_graph_rows++;
      end
      osd_graph_windows++;
    end else if (!header[3]) begin
      osd_graph_unchecked++;
    end

    if (!exp_last) begin
      foreach (shape.bnd_slot[k]) begin
        int unsigned round = first_round + shape.bnd_round[k];
        if (shape.bnd_slot[k] >= decided || !osd_decision(beats, shape.bnd_slot[k])) continue;
        if (round < experiment.carry.size()) experiment.carry[round][shape.bnd_det[k]] ^= 1'b1;
      end
    end
  endfunction

  // Only tests that send the case's stream as it is, without aborts, resets
  // or bad packets, can follow carries from the results
  function automatic void osd_graph_setup(string dir, tb_item stream[$]);
    osd_load_graph(dir);
    if (osd_shapes.num() == 0) return;
    if (!(test_name inside {"case", "backpressure", "parity"})) return;
    osd_stream_detectors(stream);
    osd_graph_on = 1;
  endfunction

  // COUNTERS AND EXPECTATIONS
  task automatic osd_end();
    int unsigned addrs[5] = '{RegOsdWindows, RegOsdSolved, RegOsdOverflow, RegOsdFailed, RegOsdCycles};
    string names[5] = '{"OSD_WINDOWS", "OSD_SOLVED", "OSD_OVERFLOW", "OSD_FAILED", "OSD_CYCLES"};
    int unsigned value[5];
    int unsigned minimum[3] = '{0, 0, 0};
    string expect_text;
    int unsigned graph_windows;

    foreach (addrs[i]) host.read(addrs[i], value[i]);
    for (int flag = 0; flag < 3; flag++)
      if (longint'(value[flag+1]) != osd_seen[flag])
        control.fail($sformatf("%s reads %0d, results since reset show %0d", names[flag+1], value[flag+1],
                               osd_seen[flag]));
    if (value[0] != value[1] + value[2] + value[3])
      control.fail($sformatf("OSD_WINDOWS %0d is not the sum of its outcomes %0d + %0d + %0d", value[0], value[1],
                             value[2], value[3]));
    if ((value[4] != 0) != (value[0] != 0) || value[4] < value[0])
      control.fail($sformatf("OSD_CYCLES %0d with OSD_WINDOWS %0d", value[4], value[0]));
    $display("counter OSD_WINDOWS %0d OSD_SOLVED %0d OSD_OVERFLOW %0d OSD_FAILED %0d OSD_CYCLES %0d", value[0],
             value[1], value[2], value[3], value[4]);
    $display("post-processor: %0d solved, %0d overflow, %0d failed; windows in a row %0d in one context, %0d across",
             osd_total[0], osd_total[1], osd_total[2], osd_pairs_same, osd_pairs_cross);
    if (osd_graph_on)
      $display("H e = s: %0d converged windows, %0d rows checked, %0d windows unconverged or without decisions",
               osd_graph_windows, osd_graph_rows, osd_graph_unchecked);

    if ($value$plusargs("osd_expect=%s", expect_text)) begin
      if ($sscanf(expect_text, "%d,%d,%d", minimum[0], minimum[1], minimum[2]) != 3)
        control.fail($sformatf("+osd_expect=%s: give solved,overflow,failed", expect_text));
      for (int flag = 0; flag < 3; flag++)
        if (osd_total[flag] < longint'(minimum[flag]))
          control.fail($sformatf("post-processor outcome %0d seen %0d times, the test needs %0d", flag,
                                 osd_total[flag], minimum[flag]));
    end
    if ($test$plusargs("osd_none") && (osd_total[0] + osd_total[1] + osd_total[2] != 0 || value[0] != 0))
      control.fail("the post-processor ran with OSD disabled");
    if ($test$plusargs("osd_pairs") && (osd_pairs_same == 0 || osd_pairs_cross == 0))
      control.fail($sformatf("post-processed windows in a row: %0d in one context, %0d across, the test needs both",
                             osd_pairs_same, osd_pairs_cross));
    if ($value$plusargs("osd_graph=%d", graph_windows) && osd_graph_windows < longint'(graph_windows))
      control.fail($sformatf("H e = s checked on %0d converged windows, the test needs %0d", osd_graph_windows,
                             graph_windows));
  endtask

  // STOPS INSIDE THE POST-PROCESSOR
  // The first experiment of the case is sent again for each placement. After
  // the result of its window 0, OSD_CYCLES is read until it has grown by the
  // placement's offset, which puts window 1 inside its post-processor, and
  // the stop comes at once. The offsets spread over the span that window 1
  // took in a first run without a stop.
  int unsigned osd_placements = 8;
  int unsigned osd_stops_inside;
  int unsigned osd_stops_in_step[3];  // pass, walk, solve

  // STEP MONITOR
  // The engine's step, from the control's contract signals, only to place
  // and classify the stops. The spans of the last post-processing that ended
  // are kept, in cycles from its first busy cycle.
  typedef enum int {
    OsdIdle,
    OsdPass,
    OsdWalk,
    OsdSolve
  } osd_step_e;
  osd_step_e osd_step = OsdIdle;
  int unsigned osd_busy_cycles;
  int osd_span_first[3];
  int osd_span_last[3];
  int osd_last_first[3];
  int osd_last_last[3];
  int osd_period_first[$];  // three per post-processing that ended, in order
  int osd_period_last[$];
  bit osd_watch_write;
  osd_step_e osd_step_at_write;
  int unsigned osd_cycle_at_write;

  function automatic string osd_step_name(osd_step_e step);
    case (step)
      OsdPass: return "pass";
      OsdWalk: return "walk";
      OsdSolve: return "solve";
      default: return "idle";
    endcase
  endfunction

`ifndef TB_NETLIST
  bit osd_trace = $test$plusargs("osd_trace");
  osd_step_e osd_traced = OsdIdle;

  always @(posedge clk) begin
    if (osd_trace && osd_step != osd_traced) begin
      $display("[%0d] engine post-processor step %s, busy cycle %0d", control.cycle, osd_step_name(osd_step),
               osd_busy_cycles);
      osd_traced = osd_step;
    end
    if (!rst_n || !dut.u_bp_engine.ctl_osd_busy) begin
      if (osd_step != OsdIdle)
        for (int step = 0; step < 3; step++) begin
          osd_period_first.push_back(osd_span_first[step]);
          osd_period_last.push_back(osd_span_last[step]);
        end
      osd_step = OsdIdle;
      osd_busy_cycles = 0;
    end else begin
      if (osd_step == OsdIdle) begin
        osd_step = OsdPass;
        osd_span_first = '{-1, -1, -1};
        osd_span_last = '{-1, -1, -1};
      end
      if (dut.u_bp_engine.eng_vnu_osd.walk_start) osd_step = OsdWalk;
      else if (dut.u_bp_engine.ctl_osd_solve) osd_step = OsdSolve;
      else if (dut.u_bp_engine.vnu_eng_osd.walk_done || dut.u_bp_engine.osd_ctl_solve_done) osd_step = OsdPass;
      if (osd_span_first[osd_step-1] < 0) osd_span_first[osd_step-1] = int'(osd_busy_cycles);
      osd_span_last[osd_step-1] = int'(osd_busy_cycles);
      osd_busy_cycles++;
    end
    if (osd_watch_write && axil_if.awvalid && axil_if.awready) begin
      osd_step_at_write = osd_step;
      osd_cycle_at_write = osd_busy_cycles;
      osd_watch_write = 0;
    end
  end
`endif

  function automatic bit osd_test(string name);
    return name == "osd_stop";
  endfunction

  function automatic void osd_first_experiment(tb_item stream[$], ref tb_item experiment[$]);
    int starts = 0;
    experiment.delete();
    foreach (stream[i]) begin
      if (!stream[i].is_packet()) continue;
      if (stream[i].ctx() != 0) continue;
      if (stream[i].first_round()) starts++;
      if (starts > 1) break;
      experiment.push_back(stream[i]);
    end
  endfunction

  task automatic osd_wait_result(longint unsigned count, string what);
    longint unsigned since = control.cycle;
    while (res_packets < count && !control.stop) begin
      @(posedge clk);
      if (control.cycle - since > stall_cycles) begin
        control.fail($sformatf("%s: no result for %0d cycles", what, stall_cycles));
        $fatal(1, "hang");
      end
    end
  endtask

  // Span of window 1's post-processor, from OSD_CYCLES read at the results of
  // windows 0 and 1. The result of window 1 can leave after window 2 has
  // started, so where the monitor sees the steps it gives the span instead.
  task automatic osd_calibrate(tb_item experiment[$], output int unsigned span);
    longint unsigned base = res_packets;
    int unsigned at_window0;
    int unsigned at_window1;
    int unsigned periods = osd_period_first.size();
    stream_running = 1;
    fork
      run_stream(experiment);
    join_none
    osd_wait_result(base + 1, "calibration, window 0");
    host.read(RegOsdCycles, at_window0);
    osd_wait_result(base + 2, "calibration, window 1");
    host.read(RegOsdCycles, at_window1);
    wait_results("calibration");
    span = at_window1 - at_window0;
`ifndef TB_NETLIST
    if (osd_period_first.size() < periods + 6) begin
      control.fail("calibration: the engine did not post-process windows 0 and 1");
      return;
    end
    span = 0;
    for (int step = 0; step < 3; step++) begin
      osd_last_first[step] = osd_period_first[periods+3+step];
      osd_last_last[step] = osd_period_last[periods+3+step];
      if (osd_last_last[step] + 1 > int'(span)) span = osd_last_last[step] + 1;
    end
`endif
    $display("[%0d] window 1 of the experiment: %0d post-processor cycles", control.cycle, span);
`ifndef TB_NETLIST
    for (int step = 0; step < 3; step++)
      $display("window 1 %s: cycles %0d to %0d", osd_step_name(osd_step_e'(step + 1)), osd_last_first[step],
               osd_last_last[step]);
`endif
    if (span < 32) control.fail($sformatf("window 1 spends %0d cycles in the post-processor, too few to place stops", span));
  endtask

  task automatic osd_place(tb_case test_case, tb_item experiment[$], int unsigned offset, string stop);
    longint unsigned base = res_packets;
    int unsigned headers = relay_headers.size();
    int unsigned start;
    int unsigned value;
    int unsigned windows;
    bit landed;

    stream_running = 1;
    fork
      run_stream(experiment);
    join_none
    osd_wait_result(base + 1, "placement, window 0");
    // Every round is in before the stop, so an abort leaves no round behind it
    wait (!stream_running);
    host.read(RegOsdCycles, start);
    value = start;
    while (value - start < offset && res_packets == base + 1) host.read(RegOsdCycles, value);
    landed = res_packets == base + 1 && value - start >= offset;
    if (landed) osd_stops_inside++;
    $display("[%0d] %s at post-processor cycle %0d of window 1 (offset %0d)%s", control.cycle, stop,
             value - start, offset, landed ? "" : ": window 1 already done");
    osd_step_at_write = OsdIdle;
    if (stop == "reset") begin
      osd_step_at_write  = osd_step;
      osd_cycle_at_write = osd_busy_cycles;
    end else begin
      osd_watch_write = 1;
    end

    case (stop)
      "abort": begin
        windows = lbvm_outstanding(0) + 1;
        host.write(ctx_reg(0, CtxCmd), 1);
        osd_note_step(landed);
        wait_results("after the abort");
        if (landed) begin
          for (int unsigned k = 1; k < windows; k++) begin
            logic [63:0] header;
            if (headers + k >= relay_headers.size()) begin
              control.fail($sformatf("abort placement: result of window %0d missing", k));
              break;
            end
            header = relay_headers[headers+k];
            if (header[5] != (k > 1))
              control.fail($sformatf("abort inside window 1's post-processor: window %0d (header %h) aborted %b",
                                     k, header, header[5]));
          end
          if (windows < 3) control.fail($sformatf("the abort met %0d windows, the test needs three", windows));
        end
      end
      "reset": begin
        osd_note_step(landed);
        reset_block(test_random.range(1, 8), 1);
        check_registers("after the reset in the post-processor");
        load_tables(test_case);
        apply_config(test_case);
      end
      default: begin
        int unsigned ctrl;
        int unsigned status = 0;
        int unsigned grant_value;
        int unsigned later_value;
        longint unsigned since = control.cycle;
        void'(lbvm_reg_predict(RegCtrl, ctrl));
        host.write(RegCtrl, ctrl | 2);
        osd_note_step(landed);
        while (!status[0]) begin
          host.read(RegGstatus, status);
          control.check_wait(since, "struct_grant after a request in the post-processor");
        end
        host.read(RegOsdCycles, grant_value);
        repeat (200) @(posedge clk);
        host.read(RegOsdCycles, later_value);
        if (later_value != grant_value)
          control.fail($sformatf("struct_grant while the post-processor runs: OSD_CYCLES %0d at the grant, %0d later",
                                 grant_value, later_value));
        $display("[%0d] struct_grant %0d cycles after the request, OSD_CYCLES grew by %0d", control.cycle,
                 control.cycle - since, grant_value - value);
        lbvm_struct_granted();
        osd_rewrite_record(test_case);
        struct_update_end();
        wait_results("after the structural update");
      end
    endcase
  endtask

  function automatic void osd_note_step(bit landed);
    $display("[%0d] stop taken in the %s step, busy cycle %0d", control.cycle, osd_step_name(osd_step_at_write),
             osd_cycle_at_write);
    if (landed && osd_step_at_write != OsdIdle) osd_stops_in_step[osd_step_at_write-1]++;
  endfunction

  // Record 0 of the graph written again with its own words inside the grant
  task automatic osd_rewrite_record(tb_case test_case);
    bit selected = 0;
    foreach (test_case.tbl_id[i]) begin
      if (test_case.tbl_id[i] != 0 || test_case.tbl_entry[i] != 0) continue;
      if (!selected) begin
        host.write(RegTblSel, 0);
        host.write(RegTblEntry, 0);
        host.write(RegTblWord, 0);
        selected = 1;
      end
      host.write(RegTblData, test_case.tbl_data[i]);
    end
  endtask

  task automatic run_osd_test(tb_case test_case, ref tb_item stream[$]);
    tb_item experiment[$];
    int unsigned span;
    int unsigned offsets[$];
    string stop = "abort";
    int unsigned delay_percent = host.delay_percent;

    void'($value$plusargs("stop=%s", stop));
    void'($value$plusargs("osd_placements=%d", osd_placements));
    if (!(stop inside {"abort", "reset", "struct"})) begin
      control.fail($sformatf("+stop=%s: abort, reset or struct", stop));
      return;
    end
    osd_first_experiment(stream, experiment);
    load_tables(test_case);
    apply_config(test_case);

    // Register reads without host delays, so the offsets land closely
    host.delay_percent = 0;
    osd_calibrate(experiment, span);
    // The middle of each step first where the monitor saw them, then offsets
    // spread over the span
`ifndef TB_NETLIST
    // The mark pass ends where walk 0 starts
    if (osd_last_first[1] > 0) offsets.push_back(osd_last_first[1] / 2);
    for (int step = 1; step < 3; step++) begin
      int first = osd_last_first[step];
      int last = osd_last_last[step];
      if (first >= 0) offsets.push_back(int'((first + last) / 2));
    end
`endif
    for (int unsigned k = 0; k < osd_placements; k++) offsets.push_back(1 + (k * (span - 16)) / (osd_placements - 1));
    foreach (offsets[k]) begin
      if (control.errors != 0) break;
      osd_place(test_case, experiment, offsets[k], stop);
    end
    host.delay_percent = delay_percent;
    $display("stops inside the post-processor: %0d of %0d, in a pass %0d, a walk %0d, a solve %0d", osd_stops_inside,
             offsets.size(), osd_stops_in_step[0], osd_stops_in_step[1], osd_stops_in_step[2]);
    if (osd_stops_inside * 2 < offsets.size())
      control.fail($sformatf("only %0d of %0d stops landed inside the post-processor", osd_stops_inside,
                             offsets.size()));
`ifndef TB_NETLIST
    for (int step = 0; step < 3; step++)
      if (osd_stops_in_step[step] == 0)
        control.fail($sformatf("no %s inside a %s", stop, osd_step_name(osd_step_e'(step + 1))));
`endif
    run_stream(stream);
  endtask
