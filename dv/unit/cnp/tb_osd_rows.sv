// Gathered rows of all eight processors against a row-level model of a gather pass.
module tb_osd_rows (
    output bit done,
    output int errors
);
  import lbv_pkg::*;

  localparam int Records = 6000;
  localparam int LatRows = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                                  valid_t14;
  osd_pass_e                             pass_t14;
  post_t       [NumLanes-1:0]            lane_q;
  logic        [NumLanes-1:0]            lane_mark;
  logic        [NumLanes-1:0]            lane_valid;
  seg_result_t [  NumCnp-1:0][1:0]       seg;
  logic        [OsdRowPorts-1:0]         rows_valid;
  osd_row_t    [OsdRowPorts-1:0]         rows;

  lbv_osd_rows u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pipe_rows_valid_t14(valid_t14),
      .pipe_rows_pass_t14 (pass_t14),
      .cnp_rows_q         (lane_q),
      .cnp_rows_mark      (lane_mark),
      .cnp_rows_lane_valid(lane_valid),
      .cnp_rows_seg       (seg),
      .rows_osd_valid     (rows_valid),
      .rows_osd_row       (rows)
  );

  // MODEL
  // Each processor of a record holds an idle slot, one or two short rows, a
  // row of one record, or one record of a row of two. Rows are expected in
  // credit order, two cycles after their last record.
  osd_row_t expected[int][$];  // by output cycle
  osd_row_t pending[NumCnp];
  bit       pending_any[NumCnp];
  bit       second_due[NumCnp];
  int       cycle;
  int       rows_checked;
  int       rows_empty;  // rows without an indexed column, not sent
  int       rows_two;
  int       full_cycles;
  bit       gather;

  bit dense;  // every processor paired, most lanes marked

  function automatic void add_lanes(input int k, input int first_lane, input int lanes,
                                    inout osd_row_t row, inout bit any);
    for (int i = first_lane; i < first_lane + lanes; i++) begin
      int l;
      l = k * CnpLanes + i;
      lane_valid[l] = dense || ($urandom_range(3, 0) != 0);
      lane_mark[l] = lane_valid[l] && ($urandom_range(3, 0) < (dense ? 2 : 1));
      lane_q[l] = post_t'($urandom);
      if (lane_mark[l]) begin
        row.cols[lane_q[l][OsdColW-1:0]] = 1'b1;
        any = 1'b1;
      end
    end
  endfunction

  function automatic void end_row(input int k, input int h, input osd_row_t row, input bit any,
                                  input bit gather);
    bit satisfied;
    satisfied = 1'($urandom);
    seg[k][h] = '{valid: 1'b1, satisfied: satisfied, last: 1'b1};
    if (!gather) return;
    if (!any) begin
      rows_empty++;
      return;
    end
    row.resid = !satisfied;
    expected[cycle+LatRows].push_back(row);
  endfunction

  task automatic drive_record(input bit gather);
    osd_pass_e others[3] = '{PassNone, PassMark, PassGrow};
    valid_t14 = 1'b1;
    pass_t14 = gather ? PassGather : others[$urandom_range(2, 0)];
    lane_valid = '0;
    lane_mark = '0;
    seg = '0;
    for (int l = 0; l < NumLanes; l++) lane_q[l] = post_t'($urandom);
    for (int k = 0; k < NumCnp; k++) begin
      osd_row_t row;
      bit       any;
      int       kind;
      row = '0;
      any = 1'b0;
      if (second_due[k]) begin
        row = pending[k];
        any = pending_any[k];
        add_lanes(k, 0, CnpLanes, row, any);
        end_row(k, 0, row, any, gather);
        second_due[k] = 1'b0;
        rows_two++;
        continue;
      end
      kind = dense ? 1 : $urandom_range(4, 0);
      case (kind)
        1: begin
          for (int h = 0; h < 2; h++) begin
            if (dense || $urandom_range(4, 0) != 0) begin
              row = '0;
              any = 1'b0;
              add_lanes(k, h * SegLanes, SegLanes, row, any);
              end_row(k, h, row, any, gather);
            end
          end
        end
        2: begin
          add_lanes(k, 0, CnpLanes, row, any);
          end_row(k, 0, row, any, gather);
        end
        3: begin
          add_lanes(k, 0, CnpLanes, row, any);
          pending[k] = row;
          pending_any[k] = any;
          second_due[k] = 1'b1;
        end
        default: ;
      endcase
    end
  endtask

  task automatic tick();
    @(posedge clk);
    cycle++;
    #1;
    check_rows();
  endtask

  task automatic check_rows();
    osd_row_t seen[$];
    for (int r = 0; r < OsdRowPorts; r++) begin
      if (rows_valid[r]) seen.push_back(rows[r]);
    end
    if (seen.size() == OsdRowPorts) full_cycles++;
    if (!expected.exists(cycle)) begin
      if (seen.size() != 0) begin
        errors++;
        $error("cycle %0d: %0d rows without a gather record", cycle, seen.size());
      end
      return;
    end
    if (seen.size() != expected[cycle].size()) begin
      errors++;
      $error("cycle %0d: %0d rows, expected %0d", cycle, seen.size(), expected[cycle].size());
    end else begin
      foreach (seen[i]) begin
        if (seen[i] !== expected[cycle][i]) begin
          errors++;
          $error("cycle %0d row %0d: resid %b cols %h, expected resid %b cols %h", cycle, i,
                 seen[i].resid, seen[i].cols, expected[cycle][i].resid, expected[cycle][i].cols);
        end
        rows_checked++;
      end
    end
    expected.delete(cycle);
  endtask

  initial begin
    errors = 0;
    done = 1'b0;
    cycle = 0;
    valid_t14 = 1'b0;
    pass_t14 = PassNone;
    lane_q = '0;
    lane_mark = '0;
    lane_valid = '0;
    seg = '0;
    for (int k = 0; k < NumCnp; k++) second_due[k] = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int i = 0; i < Records; i++) begin
      bit any_due;
      // A pass ends with every row complete, so the pass kind and the mix change only then.
      any_due = 1'b0;
      for (int k = 0; k < NumCnp; k++) any_due |= second_due[k];
      if (!any_due) begin
        gather = ((i / 300) % 3) != 1;
        dense = (i / 150) % 4 == 3;
      end
      drive_record(gather);
      tick();
      // Gaps only where no row of two records is open
      any_due = 1'b0;
      for (int k = 0; k < NumCnp; k++) any_due |= second_due[k];
      if (!any_due) begin
        while ($urandom_range(3, 0) == 0) begin
          valid_t14 = 1'b0;
          lane_valid = '0;
          seg = '0;
          pass_t14 = osd_pass_e'($urandom);
          tick();
        end
      end
    end
    valid_t14 = 1'b0;
    lane_valid = '0;
    seg = '0;
    repeat (LatRows + 2) tick();
    $display("tb_osd_rows: %0d rows checked, %0d of two records, %0d empty, %0d cycles of 16 rows",
             rows_checked, rows_two, rows_empty, full_cycles);
    if (expected.num() != 0 || rows_checked < 10000 || full_cycles == 0 || rows_two < 1000) begin
      errors++;
      $error("rows missing or coverage too thin");
    end
    done = 1'b1;
  end

endmodule
