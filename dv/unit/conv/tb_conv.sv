module tb_conv;
  import lbv_pkg::*;

  localparam int unsigned MaxCycles = 400000;

  // ROW SHAPES PER PROCESSOR AND RECORD
  typedef enum int {
    ShapeIdle,
    ShapeFull,   // one row of up to 16 edges in this record
    ShapePair,   // two rows of up to 8 edges
    ShapeDouble  // a row over both records of the group
  } shape_e;

  typedef struct {
    shape_e shape;
    bit     half_valid[2];      // pair: which halves hold a row
    bit     satisfied[2];       // per row (half 0 for full and double rows)
    bit     flip[2][NumLanes];  // per record, lane flips
  } cnp_plan_t;

  typedef struct {
    int records;
    cnp_plan_t cnp[2][NumCnp];  // cnp[r][k]; a double row is described in cnp[0][k]
    int gap;
  } group_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic eng_conv_leg_start;
  logic [WinRowW-1:0] eng_conv_rows;
  logic eng_conv_valid;
  logic [NumLanes-1:0] vnu_conv_flip;
  seg_result_t [NumCnp-1:0][1:0] eng_conv_seg;
  logic [NumCnp-1:0] eng_conv_pair;
  logic eng_conv_group_last;
  logic conv_eng_kill;
  logic conv_gs_stop;
  logic conv_eng_converged;

  lbv_conv u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_conv_leg_start (eng_conv_leg_start),
      .eng_conv_rows      (eng_conv_rows),
      .eng_conv_valid     (eng_conv_valid),
      .vnu_conv_flip      (vnu_conv_flip),
      .eng_conv_seg       (eng_conv_seg),
      .eng_conv_pair      (eng_conv_pair),
      .eng_conv_group_last(eng_conv_group_last),
      .conv_eng_kill      (conv_eng_kill),
      .conv_gs_stop       (conv_gs_stop),
      .conv_eng_converged (conv_eng_converged)
  );

  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  // REFERENCE MODEL
  // Rows are credited in order: processors 0 to 7, half 0 before half 1, and a row of two
  // records at its second record. The leg converges at a group end with the count at the
  // window's row count; from the next cycle every record is killed.
  int model_rows;
  int model_count;
  bit model_converged;
  int converged_legs = 0;
  int killed_records = 0;

  function automatic bit any_flip(input cnp_plan_t plan, input int record, input int first_lane,
                                  input int lanes);
    bit flip;
    flip = 1'b0;
    for (int l = first_lane; l < first_lane + lanes; l++) flip |= plan.flip[record][l];
    return flip;
  endfunction

  function automatic void credit(input bit good);
    if (!good) model_count = 0;
    else if (model_count < model_rows) model_count++;
  endfunction

  // Credits the rows that end in record r of the group; returns 1 when the leg converges.
  function automatic bit model_record(input group_t group, input int r);
    for (int k = 0; k < NumCnp; k++) begin
      cnp_plan_t plan;
      plan = group.cnp[r][k];
      case (plan.shape)
        ShapeFull: credit(plan.satisfied[0] && !any_flip(plan, r, k * CnpLanes, CnpLanes));
        ShapePair: begin
          for (int h = 0; h < 2; h++) begin
            if (plan.half_valid[h]) begin
              credit(plan.satisfied[h] && !any_flip(plan, r, k * CnpLanes + h * SegLanes, SegLanes
                     ));
            end
          end
        end
        ShapeDouble: begin
          if (r == 1) begin
            credit(group.cnp[0][k].satisfied[0] && !any_flip(
                   group.cnp[0][k], 0, k * CnpLanes, CnpLanes) && !any_flip(
                   group.cnp[0][k], 1, k * CnpLanes, CnpLanes));
          end
        end
        default:   ;
      endcase
    end
    return (r == group.records - 1) && (model_count == model_rows);
  endfunction

  // DRIVER
  task automatic idle_cycle();
    eng_conv_valid <= 1'b0;
    eng_conv_group_last <= 1'b0;
    vnu_conv_flip <= '0;
    eng_conv_seg <= '0;
    eng_conv_pair <= '0;
    @(posedge clk);
    cycle++;
    check_outputs();
  endtask

  task automatic check_outputs();
    // sampled after the edge: the state reflects every record before this cycle
    #1;
    if (conv_eng_converged !== model_converged) begin
      $error("cycle %0d: converged %0b, model %0b", cycle, conv_eng_converged, model_converged);
      errors++;
    end
    if (conv_gs_stop !== model_converged) begin
      $error("cycle %0d: stop %0b, model %0b", cycle, conv_gs_stop, model_converged);
      errors++;
    end
  endtask

  task automatic leg_start(input int rows);
    eng_conv_leg_start <= 1'b1;
    eng_conv_rows <= WinRowW'(rows);
    eng_conv_valid <= 1'b0;
    @(posedge clk);
    cycle++;
    eng_conv_leg_start <= 1'b0;
    model_rows = rows;
    model_count = 0;
    model_converged = 1'b0;
    check_outputs();
  endtask

  task automatic send_group(input group_t group);
    repeat (group.gap) idle_cycle();
    for (int r = 0; r < group.records; r++) begin
      logic [NumLanes-1:0] flips;
      seg_result_t [NumCnp-1:0][1:0] segs;
      logic [NumCnp-1:0] pairs;
      bit converges;
      flips = '0;
      segs  = '0;
      pairs = '0;
      for (int k = 0; k < NumCnp; k++) begin
        cnp_plan_t plan;
        plan = (group.cnp[r][k].shape == ShapeDouble) ? group.cnp[0][k] : group.cnp[r][k];
        for (int l = 0; l < NumLanes; l++) begin
          if (plan.flip[r][l]) flips[l] = 1'b1;
        end
        case (group.cnp[r][k].shape)
          ShapeFull: begin
            segs[k][0].valid = 1'b1;
            segs[k][0].satisfied = plan.satisfied[0];
            segs[k][0].last = 1'b1;
          end
          ShapePair: begin
            pairs[k] = 1'b1;
            for (int h = 0; h < 2; h++) begin
              segs[k][h].valid = plan.half_valid[h];
              segs[k][h].satisfied = plan.satisfied[h];
              segs[k][h].last = plan.half_valid[h];
            end
          end
          ShapeDouble: begin
            if (r == 1) begin
              segs[k][0].valid = 1'b1;
              segs[k][0].satisfied = plan.satisfied[0];
              segs[k][0].last = 1'b1;
            end
          end
          default: ;
        endcase
      end
      eng_conv_valid <= 1'b1;
      vnu_conv_flip <= flips;
      eng_conv_seg <= segs;
      eng_conv_pair <= pairs;
      eng_conv_group_last <= (r == group.records - 1);
      // the kill is combinational on the record and follows the state before it
      @(negedge clk);
      if (conv_eng_kill !== model_converged) begin
        $error("cycle %0d: kill %0b, model %0b", cycle, conv_eng_kill, model_converged);
        errors++;
      end
      if (model_converged) killed_records++;
      converges = 1'b0;
      if (!model_converged) converges = model_record(group, r);
      @(posedge clk);
      cycle++;
      if (converges) begin
        model_converged = 1'b1;
        converged_legs++;
      end
      check_outputs();
    end
  endtask

  // GROUP BUILDERS
  function automatic cnp_plan_t idle_plan();
    cnp_plan_t plan;
    plan.shape = ShapeIdle;
    plan.half_valid = '{1'b0, 1'b0};
    plan.satisfied = '{1'b0, 1'b0};
    for (int r = 0; r < 2; r++) for (int l = 0; l < NumLanes; l++) plan.flip[r][l] = 1'b0;
    return plan;
  endfunction

  function automatic group_t empty_group(input int records);
    group_t group;
    group.records = records;
    group.gap = 0;
    for (int r = 0; r < 2; r++) for (int k = 0; k < NumCnp; k++) group.cnp[r][k] = idle_plan();
    return group;
  endfunction

  function automatic void set_full(inout group_t group, input int r, input int k,
                                   input bit satisfied, input int flip_lane);
    group.cnp[r][k].shape = ShapeFull;
    group.cnp[r][k].satisfied[0] = satisfied;
    if (flip_lane >= 0) group.cnp[r][k].flip[r][k*CnpLanes+flip_lane] = 1'b1;
  endfunction

  // Random rows: flips with flip_percent per row, unsatisfied with bad_percent per row.
  function automatic group_t random_group(input int flip_percent, input int bad_percent);
    group_t group;
    group = empty_group(($urandom_range(99) < 40) ? 2 : 1);
    group.gap = ($urandom_range(99) < 20) ? $urandom_range(3) : 0;
    for (int k = 0; k < NumCnp; k++) begin
      if ((group.records == 2) && ($urandom_range(99) < 25)) begin
        group.cnp[0][k].shape = ShapeDouble;
        group.cnp[1][k].shape = ShapeDouble;
        group.cnp[0][k].satisfied[0] = ($urandom_range(99) >= bad_percent);
        if ($urandom_range(99) < flip_percent) begin
          group.cnp[0][k].flip[$urandom_range(1)][k*CnpLanes+$urandom_range(CnpLanes-1)] = 1'b1;
        end
        continue;
      end
      for (int r = 0; r < group.records; r++) begin
        int pick;
        pick = $urandom_range(2);
        if (pick == 1) begin
          set_full(group, r, k, ($urandom_range(99) >= bad_percent), ($urandom_range(99
                   ) < flip_percent) ? $urandom_range(CnpLanes - 1) : -1);
        end else if (pick == 2) begin
          group.cnp[r][k].shape = ShapePair;
          for (int h = 0; h < 2; h++) begin
            group.cnp[r][k].half_valid[h] = ($urandom_range(99) < 80);
            group.cnp[r][k].satisfied[h]  = ($urandom_range(99) >= bad_percent);
            if (group.cnp[r][k].half_valid[h] && ($urandom_range(99) < flip_percent)) begin
              group.cnp[r][k].flip[r][k*CnpLanes+h*SegLanes+$urandom_range(SegLanes-1)] = 1'b1;
            end
          end
        end
      end
    end
    return group;
  endfunction

  // DIRECTED CASES
  int directed = 0;

  task automatic expect_state(input bit converged, input string what);
    directed++;
    if (model_converged != converged) begin
      $error("%s: the model says converged %0b", what, model_converged);
      errors++;
    end
  endtask

  // A flip in the last counted row resets the count that would have completed.
  task automatic directed_last_row_flip();
    group_t group;
    leg_start(4);
    group = empty_group(1);
    for (int k = 0; k < 3; k++) set_full(group, 0, k, 1'b1, -1);
    set_full(group, 0, 7, 1'b1, 11);
    send_group(group);
    expect_state(1'b0, "flip in the last counted row");
    group.cnp[0][7].flip[0][7*CnpLanes+11] = 1'b0;
    send_group(group);
    expect_state(1'b1, "same rows without the flip");
    send_group(group);
    expect_state(1'b1, "records after convergence");
  endtask

  // The first record completes the count; a flip in the second record resets it.
  task automatic directed_second_record_flip();
    group_t group;
    leg_start(3);
    group = empty_group(2);
    for (int k = 0; k < 3; k++) set_full(group, 0, k, 1'b1, -1);
    set_full(group, 1, 5, 1'b1, 0);
    send_group(group);
    expect_state(1'b0, "flip in the second record after the count completed");
    group.cnp[1][5].flip[1][5*CnpLanes] = 1'b0;
    send_group(group);
    expect_state(1'b1, "second record without the flip");
  endtask

  // A count that completes inside a group is decided only at its end.
  task automatic directed_group_end();
    group_t group;
    leg_start(2);
    group = empty_group(2);
    set_full(group, 0, 0, 1'b1, -1);
    set_full(group, 0, 1, 1'b1, -1);
    send_group(group);
    expect_state(1'b1, "count complete at the first record, decided at the second");
  endtask

  // A 32-edge row: a flip in either record spoils it, and it counts at the second record.
  task automatic directed_double_row();
    group_t group;
    leg_start(2);
    group = empty_group(2);
    group.cnp[0][2].shape = ShapeDouble;
    group.cnp[1][2].shape = ShapeDouble;
    group.cnp[0][2].satisfied[0] = 1'b1;
    group.cnp[0][2].flip[0][2*CnpLanes+3] = 1'b1;
    set_full(group, 1, 6, 1'b1, -1);
    send_group(group);
    expect_state(1'b0, "32-edge row with a flip in its first record");
    group.cnp[0][2].flip[0][2*CnpLanes+3]  = 1'b0;
    group.cnp[0][2].flip[1][2*CnpLanes+15] = 1'b1;
    send_group(group);
    expect_state(1'b0, "32-edge row with a flip in its second record");
    group.cnp[0][2].flip[1][2*CnpLanes+15] = 1'b0;
    send_group(group);
    expect_state(1'b1, "32-edge row without flips");
  endtask

  // An unsatisfied short row in half 1 after a good half 0.
  task automatic directed_pair_order();
    group_t group;
    leg_start(2);
    group = empty_group(1);
    group.cnp[0][4].shape = ShapePair;
    group.cnp[0][4].half_valid = '{1'b1, 1'b1};
    group.cnp[0][4].satisfied = '{1'b1, 1'b0};
    set_full(group, 0, 3, 1'b1, -1);
    send_group(group);
    expect_state(1'b0, "bad half 1 after good half 0");
    group.cnp[0][4].satisfied = '{1'b0, 1'b1};
    group.cnp[0][3].satisfied[0] = 1'b1;
    send_group(group);
    expect_state(1'b0, "bad half 0 leaves one good row");
    group.cnp[0][4].satisfied = '{1'b1, 1'b1};
    send_group(group);
    expect_state(1'b1, "three good rows saturate at two");
  endtask

  initial begin
    repeat (MaxCycles) @(posedge clk);
    $error("watchdog: %0d cycles", MaxCycles);
    $fatal(1, "FAIL tb_conv");
  end

  initial begin
    int legs;
    eng_conv_leg_start = 1'b0;
    eng_conv_rows = '0;
    eng_conv_valid = 1'b0;
    vnu_conv_flip = '0;
    eng_conv_seg = '0;
    eng_conv_pair = '0;
    eng_conv_group_last = 1'b0;
    model_converged = 1'b0;
    model_rows = 0;
    model_count = 0;
    void'($urandom(1));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed_last_row_flip();
    directed_second_record_flip();
    directed_group_end();
    directed_double_row();
    directed_pair_order();

    // random legs: some converge early, some never, some saturate and run on killed
    legs = 0;
    repeat (300) begin
      int rows;
      int flip_percent;
      int bad_percent;
      rows = $urandom_range(1, 60);
      flip_percent = $urandom_range(0, 4);
      bad_percent = $urandom_range(0, 4);
      leg_start(rows);
      repeat ($urandom_range(5, 60)) send_group(random_group(flip_percent, bad_percent));
      idle_cycle();
      legs++;
    end

    $display("tb_conv: %0d directed checks, %0d random legs, %0d converged, %0d records killed",
             directed, legs, converged_legs, killed_records);
    if (errors != 0) $fatal(1, "FAIL tb_conv: %0d errors", errors);
    $display("PASS tb_conv");
    $finish;
  end

endmodule
