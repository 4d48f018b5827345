// Register file test: reset values, access types, interrupts, refused configurations, the table window,
// table banks, refused writes and the descriptor queue.
module tb_regs;
  import lbv_pkg::*;

  localparam int unsigned NumCtx = 4;
  localparam int unsigned SlotWords = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic awvalid = 0, awready, wvalid = 0, wready, bvalid, bready = 0;
  logic arvalid = 0, arready, rvalid, rready = 0;
  logic [15:0] awaddr = 0, araddr = 0;
  logic [31:0] wdata = 0, rdata;
  logic [3:0] wstrb = 4'hF;
  logic [1:0] bresp, rresp;
  logic irq;
  ctx_cfg_t [NumCtx-1:0] cfg;
  tmpl_dir_t [MaxTemplates-1:0] tmpl;
  logic [AlphaW-1:0] alpha;
  logic [BetaW-1:0] beta;
  logic corr_out, relay_enable;
  logic osd_enable, osd_grow;
  logic [LegW-1:0] relay_legs, relay_solutions;
  logic [3:0] pwl_shift;
  logic tbl_valid;
  tbl_wr_t tbl;
  logic [NumCtx-1:0] ing_abort, sch_abort;
  logic ing_abort_next;
  ctx_status_t [NumCtx-1:0] status = '0;
  logic bad_packet = 0;
  events_t eng_events = '0, cmt_events = '0, sch_events = '0;
  logic pg_parity_valid = 0;
  logic [2:0] pg_parity_count = 0;
  logic [1:0] cmt_parity_count = 0;
  logic [15:0] pg_parity_entry = 0;
  logic [NumCtx-1:0] tbl_bank;
  logic form_valid = 0, form_bank = 0, done_valid = 0, done_bank = 0;
  logic struct_req;
  logic grant_in = 0;
  logic grant_follows = 1;  // grant the structural update one cycle after the request
  logic dma_req_valid, dma_req_ready = 0;
  dma_req_t dma_req;
  logic dma_done_valid = 0, dma_done_error = 0;
  logic dma_tbl_valid = 0, dma_tbl_ready;
  tbl_wr_t dma_tbl = '0;
  logic dma_beat = 0;

  lbv_regs #(
      .NumCtx(NumCtx),
      .SlotWords(SlotWords)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .irq(irq),
      .regs_all_cfg(cfg),
      .regs_all_tmpl(tmpl),
      .regs_eng_alpha(alpha),
      .regs_eng_beta(beta),
      .regs_cmt_corr_out(corr_out),
      .regs_eng_relay_enable(relay_enable),
      .regs_eng_relay_legs(relay_legs),
      .regs_eng_relay_solutions(relay_solutions),
      .regs_eng_osd_enable(osd_enable),
      .regs_eng_osd_grow(osd_grow),
      .regs_pg_pwl_shift(pwl_shift),
      .regs_all_tbl_valid(tbl_valid),
      .regs_all_tbl(tbl),
      .regs_ing_abort(ing_abort),
      .regs_ing_abort_next(ing_abort_next),
      .regs_sch_abort(sch_abort),
      .regs_ing_tbl_bank(tbl_bank),
      .ing_regs_form_valid(form_valid),
      .ing_regs_form_bank(form_bank),
      .sch_regs_win_done_valid(done_valid),
      .sch_regs_win_done_bank(done_bank),
      .regs_sch_struct_req(struct_req),
      .sch_regs_struct_grant(grant_in),
      .dq_dma_req_valid(dma_req_valid),
      .dq_dma_req_ready(dma_req_ready),
      .dq_dma_req(dma_req),
      .dma_dq_done_valid(dma_done_valid),
      .dma_dq_done_error(dma_done_error),
      .dma_tbl_valid(dma_tbl_valid),
      .dma_tbl_ready(dma_tbl_ready),
      .dma_tbl(dma_tbl),
      .dma_regs_beat(dma_beat),
      .ing_regs_status(status),
      .ing_regs_bad_packet(bad_packet),
      .eng_regs_events(eng_events),
      .cmt_regs_events(cmt_events),
      .sch_regs_events(sch_events),
      .cmt_regs_parity_count(cmt_parity_count),
      .pg_regs_parity_valid(pg_parity_valid),
      .pg_regs_parity_count(pg_parity_count),
      .pg_regs_parity_entry(pg_parity_entry),
      .pg_regs_parity_table(TblMech)
  );

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #2_000_000;
    $error("watchdog: test did not finish");
    $fatal(1, "FAIL tb_regs");
  end

  int checks = 0;
  task automatic check(input string what, input logic [31:0] seen, input logic [31:0] expected);
    checks++;
    if (seen !== expected) begin
      $error("%s: seen %h expected %h", what, seen, expected);
      errors++;
    end
  endtask

  // REFERENCE MODEL (from the register tables of the interface specification)
  typedef struct {
    bit enable;
    bit [5:0] w;
    bit [5:0] c;
    bit [1:0] p;
    bit [9:0] m;
    bit [7:0] iter;
    bit [31:0] budget;
    bit [31:0] posmap0;
    bit [31:0] posmap1;
    bit [7:0] posmap2;
    bit config_error;
  } ctx_model_t;

  bit corr_m;
  bit struct_m;
  bit [4:0] alpha_m;
  bit [3:0] beta_m;
  bit [7:0] irq_status_m, irq_enable_m;
  bit [2:0] legs_m, sols_m;
  bit relay_en_m;
  bit [3:0] pwl_m;
  bit osd_en_m, osd_grow_m;
  bit [4:0] tbl_sel_m;
  bit sel_bank_m;
  bit staged_refused_m;
  bit tblbank_m[NumCtx];
  int hold_m[2];
  bit load_active_m;  // a descriptor load owns the table bus
  bit struct_load_m;  // that load is structural
  bit [31:0] desc_m[3];
  bit [15:0] seq_m;
  int waiting_m, comp_m;
  bit running_m;
  desc_done_t comp_expected[$];
  bit [15:0] tbl_entry_m;
  bit [6:0] tbl_word_m;
  bit [4:0] err_table_m;
  bit [7:0] err_count_m;
  bit [15:0] err_entry_m;
  bit [31:0] counter_m[20];  // RESULTS to DMA_BEATS, then OSD_WINDOWS to OSD_CYCLES
  ctx_model_t ctx_m[NumCtx];
  int abort_expected[NumCtx];
  tbl_wr_t tbl_expected[$];
  bit [63:0] tmpl_m[16];
  bit tmpl_written[16];
  bit [31:0] tmpl_low_m;

  function automatic void tmpl_model(input int id, input int entry, input int word,
                                     input bit [31:0] data);
    if (id == 1 && entry < 16) begin
      if (word == 0) tmpl_low_m = data;
      if (word == 1) begin
        tmpl_m[entry] = {data, tmpl_low_m};
        tmpl_written[entry] = 1;
      end
    end
  endfunction

  function automatic int words_per_entry(input int id);
    case (id)
      0: return 81;
      1: return 2;
      2: return 2;
      3: return 1;
      4: return 1;
      5: return 1;
      6: return 33;
      7: return 1;
      8: return 1;
      9: return 1;
      10: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    corr_m = 0;
    struct_m = 0;
    sel_bank_m = 0;
    staged_refused_m = 0;
    foreach (tblbank_m[i]) tblbank_m[i] = 0;
    hold_m = '{0, 0};
    load_active_m = 0;
    struct_load_m = 0;
    desc_m = '{0, 0, 0};
    seq_m = 0;
    waiting_m = 0;
    comp_m = 0;
    running_m = 0;
    comp_expected.delete();
    alpha_m = 12;
    beta_m = 0;
    irq_status_m = 0;
    irq_enable_m = 0;
    legs_m = 4;
    sols_m = 1;
    relay_en_m = 1;
    pwl_m = 0;
    osd_en_m = 0;
    osd_grow_m = 0;
    tbl_sel_m = 0;
    tbl_entry_m = 0;
    tbl_word_m = 0;
    err_table_m = 0;
    err_count_m = 0;
    err_entry_m = 0;
    foreach (counter_m[i]) counter_m[i] = 0;
    foreach (ctx_m[i]) ctx_m[i] = '{default: 0};
  endfunction

  // Byte strobes are ignored: every write is whole.
  function automatic bit [31:0] strobed(input bit [31:0] old, input bit [31:0] data,
                                        input bit [3:0] strb);
    return data;
  endfunction

  function automatic bit grant_m();
    return (struct_m || struct_load_m) && (grant_follows ? 1'b1 : grant_in);
  endfunction

  function automatic bit bank_in_use_m(input bit b);
    for (int c = 0; c < NumCtx; c++) if (ctx_m[c].enable && tblbank_m[c] == b) return 1;
    return hold_m[b] != 0;
  endfunction

  function automatic bit config_ok(input ctx_model_t x);
    int beats;
    beats = (x.m + 63) / 64;
    return x.w >= 1 && x.w <= 32 && x.c >= 1 && x.c <= x.w && x.m >= 1 && x.m <= 512 &&
        x.w * beats <= 64 && (x.p == 2 || x.p == 3) && x.iter >= 1;
  endfunction

  function automatic bit [31:0] model_read(input bit [15:0] addr);
    bit [13:0] a;
    a = addr[15:2];
    if (addr < 16'h100) begin
      case (addr & 16'hFFFC)
        16'h000: return 32'h4C425044;
        16'h004: return {8'd0, 16'(SlotWords), 4'(NumCtx - 1), 4'b1111};
        16'h008: return {30'd0, struct_m, corr_m};
        16'h00C: return {20'd0, beta_m, 3'd0, alpha_m};
        16'h010: return {24'd0, irq_status_m};
        16'h014: return {24'd0, irq_enable_m};
        16'h018: return {23'd0, relay_en_m, 1'b0, sols_m, 1'b0, legs_m};
        16'h01C: return {28'd0, pwl_m};
        16'h020: return {23'd0, sel_bank_m, 3'd0, tbl_sel_m};
        16'h024: return {16'd0, tbl_entry_m};
        16'h028: return {25'd0, tbl_word_m};
        16'h030: return {err_entry_m, err_count_m, 3'd0, err_table_m};
        16'h034: return {11'd0, 5'(comp_m), 3'd0, 5'(waiting_m), 6'd0, running_m, grant_m()};
        16'h038: return 32'h0001_0100;
        16'h03C: return {30'd0, osd_grow_m, osd_en_m};
        16'h080: return desc_m[0] & 32'hFF01_1F03;
        16'h084: return desc_m[1];
        16'h088: return desc_m[2];
        16'h090: begin
          if (comp_expected.size() == 0) return 0;
          return {1'b1, 1'b0, comp_expected[0].status, 12'd0, comp_expected[0].seq};
        end
        default: begin
          if (addr >= 16'h040 && addr < 16'h07C) return counter_m[(addr-16'h040)/4];
          if (addr >= 16'h0A0 && addr < 16'h0B4) return counter_m[15+(addr-16'h0A0)/4];
          return 0;
        end
      endcase
    end else if (addr < 16'h100 + 16'h40 * NumCtx) begin
      int c;
      int off;
      c   = (addr - 16'h100) / 16'h40;
      off = (addr - 16'h100) % 16'h40 & ~3;
      case (off)
        'h00: return {6'd0, ctx_m[c].p, 2'd0, ctx_m[c].c, 2'd0, ctx_m[c].w, 7'd0, ctx_m[c].enable};
        'h04: return {8'd0, ctx_m[c].iter, 6'd0, ctx_m[c].m};
        'h08: return ctx_m[c].budget;
        'h0C: return ctx_m[c].posmap0;
        'h10: return ctx_m[c].posmap1;
        'h14: return {24'd0, ctx_m[c].posmap2};
        'h1C:
        return {
          status[c].expected_round,
          11'd0,
          status[c].last_error,
          ctx_m[c].config_error,
          status[c].open
        };
        'h20: return {12'd0, status[c].exp_tag, status[c].win_seq};
        'h24: return {31'd0, tblbank_m[c]};
        default: return 0;
      endcase
    end
    return 0;
  endfunction

  function automatic void model_write(input bit [15:0] addr, input bit [31:0] data,
                                      input bit [3:0] strb);
    bit [31:0] set;
    set = data;
    if (addr < 16'h100) begin
      case (addr & 16'hFFFC)
        16'h008: begin
          corr_m   = data[0];
          struct_m = data[1];
        end
        16'h00C: begin
          bit [31:0] v;
          v = strobed(model_read(16'h00C), data, strb);
          alpha_m = v[4:0];
          beta_m = v[11:8];
        end
        16'h010: irq_status_m &= ~set[7:0];
        16'h014: irq_enable_m = data[7:0];
        16'h018: begin
          bit [31:0] v;
          v = strobed(model_read(16'h018), data, strb);
          legs_m = v[2:0];
          sols_m = v[6:4];
          relay_en_m = v[8];
        end
        16'h01C: pwl_m = strobed({28'd0, pwl_m}, data, strb) & 4'hF;
        16'h03C: begin
          osd_en_m   = data[0];
          osd_grow_m = data[1];
        end
        16'h020: begin
          tbl_sel_m = data[4:0];
          sel_bank_m = data[8];
          staged_refused_m = 0;
        end
        16'h024: begin
          tbl_entry_m = data[15:0];
          staged_refused_m = 0;
        end
        16'h028: tbl_word_m = strobed({25'd0, tbl_word_m}, data, strb) & 7'h7F;
        16'h02C: begin
          int wpe;
          wpe = words_per_entry(tbl_sel_m);
          if (tbl_word_m < wpe) begin
            tbl_wr_t t;
            bit refused;
            bit banked;
            banked = tbl_sel_m >= 6;
            refused = load_active_m || (banked && bank_in_use_m(sel_bank_m)) ||
                (!banked && !grant_m()) || (staged_refused_m && tbl_word_m != 0);
            t = '0;
            t.table_id = tbl_id_e'(tbl_sel_m);
            t.bank = sel_bank_m;
            t.valid = 4'b0001;
            t.lane[0].entry = tbl_entry_m;
            t.lane[0].word = tbl_word_m;
            t.lane[0].last = (tbl_word_m == wpe - 1);
            t.lane[0].data = data;
            t.lane[0].parity = ^data;
            staged_refused_m = refused && !t.lane[0].last;
            if (refused) irq_status_m[3] = 1;
            else tbl_expected.push_back(t);
            if (!refused) tmpl_model(tbl_sel_m, tbl_entry_m, tbl_word_m, data);
            if (t.lane[0].last) begin
              tbl_word_m = 0;
              tbl_entry_m++;
            end else begin
              tbl_word_m++;
            end
          end
        end
        16'h030: begin
          err_table_m = 0;
          err_count_m = 0;
          err_entry_m = 0;
        end
        16'h080: desc_m[0] = data;
        16'h084: desc_m[1] = data;
        16'h088: desc_m[2] = data;
        default: ;
      endcase
    end else if (addr < 16'h100 + 16'h40 * NumCtx) begin
      int c;
      int off;
      c   = (addr - 16'h100) / 16'h40;
      off = (addr - 16'h100) % 16'h40 & ~3;
      if (off == 'h18) begin
        if (set[0]) abort_expected[c]++;
      end else if (ctx_m[c].enable) begin
        if (off == 'h00) begin
          bit [31:0] v;
          v = strobed(model_read(addr), data, strb);
          if (!v[0]) begin
            ctx_m[c].enable = 0;
            abort_expected[c]++;
          end
        end
      end else begin
        case (off)
          'h00: begin
            bit [31:0] v;
            v = strobed(model_read(addr), data, strb);
            ctx_m[c].w = v[13:8];
            ctx_m[c].c = v[21:16];
            ctx_m[c].p = v[25:24];
            if (v[0]) begin
              if (config_ok(ctx_m[c])) begin
                ctx_m[c].enable = 1;
                ctx_m[c].config_error = 0;
              end else begin
                ctx_m[c].config_error = 1;
                irq_status_m[4] = 1;
              end
            end
          end
          'h04: begin
            bit [31:0] v;
            v = strobed(model_read(addr), data, strb);
            ctx_m[c].m = v[9:0];
            ctx_m[c].iter = v[23:16];
          end
          'h08: ctx_m[c].budget = strobed(ctx_m[c].budget, data, strb);
          'h0C: ctx_m[c].posmap0 = strobed(ctx_m[c].posmap0, data, strb);
          'h10: ctx_m[c].posmap1 = strobed(ctx_m[c].posmap1, data, strb);
          'h14: ctx_m[c].posmap2 = strobed({24'd0, ctx_m[c].posmap2}, data, strb) & 8'hFF;
          default: ;
        endcase
      end
    end
  endfunction

  // BUS MONITORS
  int abort_seen[NumCtx];
  logic abort_next_q = 1'b0;
  always @(posedge clk) abort_next_q <= rst_n && ing_abort_next;
  always @(posedge clk) begin
    if (rst_n) begin
      if (abort_next_q !== (|ing_abort)) begin
        $error("abort announcement %b, abort pulses %b", abort_next_q, ing_abort);
        errors++;
      end
      for (int c = 0; c < NumCtx; c++) begin
        if (ing_abort[c]) abort_seen[c]++;
        if (ing_abort[c] !== sch_abort[c]) begin
          $error("abort pulses differ on context %0d", c);
          errors++;
        end
      end
      if (tbl_valid) begin
        if (tbl_expected.size() == 0) begin
          $error("unexpected table write %p", tbl);
          errors++;
        end else begin
          tbl_wr_t e;
          e = tbl_expected.pop_front();
          if (tbl !== e) begin
            $error("table write %p expected %p", tbl, e);
            errors++;
          end
        end
      end
    end
  end

  // AXI4-LITE MANAGER
  // order: 0 address first, 1 data first, 2 both together
  task automatic axi_write(input bit [15:0] addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF, input int order = 2);
    bit aw_done;
    bit w_done;
    int guard;
    aw_done = 0;
    w_done  = 0;
    guard   = 0;
    @(negedge clk);
    while (!aw_done || !w_done) begin
      awvalid = !aw_done && (order != 1 || w_done);
      awaddr  = awvalid ? addr : 16'hFFFF;
      wvalid  = !w_done && (order != 0 || aw_done);
      wdata   = wvalid ? data : ~data;
      wstrb   = strb;
      @(posedge clk);
      if (awvalid && awready) aw_done = 1;
      if (wvalid && wready) w_done = 1;
      @(negedge clk);
      if (++guard > 100) begin
        $error("write handshake hung");
        errors++;
        break;
      end
    end
    awvalid = 0;
    wvalid  = 0;
    bready  = 1;
    do @(posedge clk); while (!bvalid);
    model_write(addr, data, strb);
    @(negedge clk);
    bready = 0;
  endtask

  task automatic axi_read(input bit [15:0] addr, output bit [31:0] data);
    @(negedge clk);
    arvalid = 1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 0;
    rready  = 1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    @(negedge clk);
    rready = 0;
  endtask

  task automatic read_check(input bit [15:0] addr);
    bit [31:0] d;
    axi_read(addr, d);
    check($sformatf("read %h", addr), d, model_read(addr));
    // DESC_DONE removes the completion it returns.
    if (addr == 16'h090 && comp_expected.size() != 0) begin
      void'(comp_expected.pop_front());
      comp_m--;
    end
  endtask

  task automatic check_all();
    for (int a = 0; a < 16'h100; a += 4) read_check(16'(a));
    for (int a = 16'h100; a < 16'h100 + 16'h40 * (NumCtx + 1); a += 4) read_check(16'(a));
    read_check(16'hFFFC);
    read_check(16'h8000);
  endtask

  task automatic check_outputs();
    for (int c = 0; c < NumCtx; c++) begin
      check($sformatf("cfg %0d enable", c), cfg[c].enable, ctx_m[c].enable);
      check($sformatf("cfg %0d rounds", c), cfg[c].rounds, ctx_m[c].w);
      check($sformatf("cfg %0d commit", c), cfg[c].commit, ctx_m[c].c);
      check($sformatf("cfg %0d phases", c), cfg[c].phases, ctx_m[c].p);
      check($sformatf("cfg %0d dets", c), cfg[c].dets, ctx_m[c].m);
      check($sformatf("cfg %0d iter", c), cfg[c].max_iter, ctx_m[c].iter);
      check($sformatf("cfg %0d budget", c), cfg[c].budget, ctx_m[c].budget);
      for (int p = 0; p < NumPositions; p++) begin
        bit [71:0] map;
        map = {ctx_m[c].posmap2, ctx_m[c].posmap1, ctx_m[c].posmap0};
        check($sformatf("cfg %0d position %0d", c, p), pos_template(cfg[c].pos_map, 5'(p)),
              map[4*p+:4]);
      end
    end
    for (int t = 0; t < 16; t++) begin
      if (tmpl_written[t]) begin
        check($sformatf("template %0d high", t), 32'(tmpl[t] >> 32), tmpl_m[t][63:32]);
        check($sformatf("template %0d low", t), tmpl[t][31:0], tmpl_m[t][31:0]);
      end
    end
    check("alpha", alpha, alpha_m);
    check("beta", beta, beta_m);
    check("corr_out", corr_out, corr_m);
    check("relay legs", relay_legs, legs_m > 4 ? 4 : legs_m);
    check("relay solutions", relay_solutions, sols_m == 0 ? 1 : sols_m);
    check("relay enable", relay_enable, relay_en_m);
    check("pwl shift", pwl_shift, pwl_m);
    check("osd enable", osd_enable, osd_en_m);
    check("osd grow", osd_grow, osd_grow_m);
    check("irq", irq, |(irq_status_m & irq_enable_m));
    for (int c = 0; c < NumCtx; c++)
      check($sformatf("aborts %0d", c), abort_seen[c], abort_expected[c]);
    check("table writes outstanding", tbl_expected.size(), 0);
  endtask

  // EVENT DRIVERS
  task automatic pulse_events(input events_t eng, input events_t cmt, input events_t sch,
                              input bit bad, input bit pg_parity, input bit [15:0] pg_entry,
                              input int cmt_count = 1, input int pg_count = 1, input bit beat = 0);
    @(negedge clk);
    eng_events = eng;
    cmt_events = cmt;
    sch_events = sch;
    bad_packet = bad;
    pg_parity_valid = pg_parity;
    pg_parity_entry = pg_entry;
    cmt_parity_count = 2'(cmt_count);
    pg_parity_count = 3'(pg_count);
    dma_beat = beat;
    @(negedge clk);
    eng_events = '0;
    cmt_events = '0;
    sch_events = '0;
    bad_packet = 0;
    pg_parity_valid = 0;
    dma_beat = 0;
    // model
    begin
      events_t all;
      all = eng | cmt | sch;
      counter_m[0] += all.result;
      counter_m[1] += all.bad_packet | bad;
      counter_m[2] += all.decode_cycle;
      counter_m[3] += all.record;
      counter_m[4] += all.edges;
      counter_m[5] += all.stall;
      counter_m[6] += all.idle_prior;
      counter_m[7] += all.idle_ingest;
      counter_m[8] += all.idle_carry;
      counter_m[9] += all.first_prior;
      counter_m[10] += all.window;
      counter_m[11] += all.iteration;
      counter_m[12] += eng.window ? eng.legs : 0;
      counter_m[13] += eng.window && eng.unconverged;
      counter_m[14] += beat;
      counter_m[15] += eng.window && eng.osd_window;
      counter_m[16] += eng.window && eng.osd_solved;
      counter_m[17] += eng.window && eng.osd_overflow;
      counter_m[18] += eng.window && eng.osd_failed;
      counter_m[19] += eng.osd_cycle;
      if (all.bad_packet | bad) irq_status_m[0] = 1;
      if (all.graph_error) irq_status_m[2] = 1;
      parity_model(eng, cmt, pg_parity, pg_entry, cmt_count, pg_count);
    end
  endtask

  function automatic void parity_model(input events_t eng, input events_t cmt, input bit pg_parity,
                                       input bit [15:0] pg_entry, input int cmt_count,
                                       input int pg_count);
    int parities;
    parities = int'(eng.parity_error) + (cmt.parity_error ? cmt_count : 0) +
        (pg_parity ? pg_count : 0);
    if (parities > 0) begin
      irq_status_m[1] = 1;
      if (err_count_m == 0) begin
        if (eng.parity_error) begin
          err_table_m = eng.parity_table;
          err_entry_m = eng.parity_entry;
        end else if (cmt.parity_error) begin
          err_table_m = cmt.parity_table;
          err_entry_m = cmt.parity_entry;
        end else begin
          err_table_m = 2;
          err_entry_m = pg_entry;
        end
      end
      err_count_m = (err_count_m + parities > 255) ? 255 : err_count_m + parities;
    end
  endfunction

  function automatic events_t random_events();
    events_t e;
    e = events_t'($bits(events_t)'({$urandom, $urandom, $urandom}));
    e.parity_table = tbl_id_e'($urandom_range(0, 10));
    return e;
  endfunction

  // TESTS
  task automatic test_reset_and_first_cycle();
    // Every ready and valid output is low while in reset.
    awvalid = 1;
    awaddr  = 16'h01C;
    wvalid  = 1;
    wdata   = 32'h5;
    arvalid = 1;
    araddr  = 16'h000;
    bready  = 1;
    rready  = 1;
    repeat (3) begin
      @(posedge clk);
      #1;
      check("awready in reset", awready, 0);
      check("wready in reset", wready, 0);
      check("arready in reset", arready, 0);
      check("bvalid in reset", bvalid, 0);
      check("rvalid in reset", rvalid, 0);
      check("irq in reset", irq, 0);
      check("table valid in reset", tbl_valid, 0);
    end
    @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    check("awready first cycle", awready, 1);
    check("wready first cycle", wready, 1);
    check("arready first cycle", arready, 1);
    @(negedge clk);
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    begin
      bit got_r;
      bit got_b;
      bit [31:0] data;
      got_r = 0;
      got_b = 0;
      repeat (6) begin
        @(posedge clk);
        if (rvalid) begin
          got_r = 1;
          data  = rdata;
        end
        if (bvalid) got_b = 1;
      end
      check("read response after the first cycle", got_r, 1);
      check("write response after the first cycle", got_b, 1);
      check("ID read in the first cycle", data, 32'h4C425044);
    end
    @(negedge clk);
    rready = 0;
    bready = 0;
    model_write(16'h01C, 32'h5, 4'hF);
    check("PWL_SHIFT written in the first cycle", pwl_shift, 4'h5);
  endtask

  task automatic test_access_types();
    bit [15:0] addrs[$];
    for (int a = 0; a < 16'h100; a += 4) addrs.push_back(16'(a));
    for (int c = 0; c < NumCtx; c++) begin
      for (int o = 0; o < 16'h40; o += 4) begin
        if (o != 'h18 && o != 'h00) addrs.push_back(16'(16'h100 + 16'h40 * c + o));
      end
    end
    addrs.push_back(16'h100 + 16'h40 * NumCtx);
    // all ones, all zeros, random, then byte strobes, in each handshake order
    foreach (addrs[i]) begin
      if (addrs[i] == 16'h02C || addrs[i] == 16'h010 || addrs[i] == 16'h08C) continue;
      axi_write(addrs[i], 32'hFFFF_FFFF, 4'hF, i % 3);
      read_check(addrs[i]);
      axi_write(addrs[i], 32'h0, 4'hF, (i + 1) % 3);
      read_check(addrs[i]);
      axi_write(addrs[i], $urandom, 4'($urandom), (i + 2) % 3);
      read_check(addrs[i]);
    end
    check_outputs();
  endtask

  task automatic test_irq();
    events_t e;
    axi_write(16'h014, 32'hFF);
    e = '0;
    e.graph_error = 1;
    pulse_events(e, '0, '0, 0, 0, 0);
    read_check(16'h010);
    check_outputs();
    pulse_events('0, '0, '0, 1, 0, 0);
    pulse_events('0, '0, '0, 0, 1, 16'h0123);
    read_check(16'h010);
    read_check(16'h030);
    // W1C: a zero bit leaves its flag alone
    axi_write(16'h010, 32'h4);
    read_check(16'h010);
    check_outputs();
    axi_write(16'h014, 32'h4);
    check_outputs();
    axi_write(16'h010, 32'hFFFF_FFFF);
    read_check(16'h010);
    check_outputs();
    // An event in the cycle of the clearing write survives it.
    fork
      axi_write(16'h010, 32'h1);
      begin
        wait (awvalid);
        @(posedge clk);
        @(negedge clk);
        bad_packet = 1;
        @(negedge clk);
        bad_packet = 0;
      end
    join
    counter_m[1]++;
    irq_status_m[0] = 1;
    read_check(16'h010);
    read_check(16'h044);
    axi_write(16'h010, 32'hFF);
    axi_write(16'h014, 32'h0);
    check_outputs();
  endtask

  typedef struct {
    int w,  cc, m, p, iter;
    bit ok;
  } cfg_case_t;

  task automatic test_config();
    int c;
    cfg_case_t cases[$];
    // Each rule broken once: W, C, M, W * ceil(M/64), P, iteration limit.
    cases.push_back('{0, 1, 64, 2, 1, 0});
    cases.push_back('{33, 1, 64, 2, 1, 0});
    cases.push_back('{4, 0, 64, 2, 1, 0});
    cases.push_back('{4, 5, 64, 2, 1, 0});
    cases.push_back('{4, 4, 0, 2, 1, 0});
    cases.push_back('{4, 4, 513, 2, 1, 0});
    cases.push_back('{9, 4, 512, 2, 1, 0});
    cases.push_back('{32, 4, 129, 3, 1, 0});
    cases.push_back('{32, 4, 65, 3, 1, 1});
    cases.push_back('{4, 4, 64, 0, 1, 0});
    cases.push_back('{4, 4, 64, 1, 1, 0});
    cases.push_back('{4, 4, 64, 2, 0, 0});
    cases.push_back('{8, 8, 512, 3, 1, 1});
    cases.push_back('{32, 1, 128, 2, 255, 1});
    cases.push_back('{32, 32, 64, 2, 1, 1});
    cases.push_back('{1, 1, 1, 3, 1, 1});
    foreach (cases[i]) begin
      c = i % NumCtx;
      axi_write(16'h104 + 16'h40 * c, {8'd0, 8'(cases[i].iter), 6'd0, 10'(cases[i].m)});
      axi_write(16'h100 + 16'h40 * c, {
                6'd0, 2'(cases[i].p), 2'd0, 6'(cases[i].cc), 2'd0, 6'(cases[i].w), 8'd1});
      check($sformatf("config case %0d accepted", i), cfg[c].enable, cases[i].ok);
      read_check(16'h100 + 16'h40 * c);
      read_check(16'h11C + 16'h40 * c);
      read_check(16'h010);
      if (cases[i].ok) begin
        // Locked while enabled: configuration writes are ignored.
        axi_write(16'h104 + 16'h40 * c, 32'h00FF_01FF);
        axi_write(16'h108 + 16'h40 * c, 32'h1234_5678);
        axi_write(16'h10C + 16'h40 * c, 32'h1234_5678);
        axi_write(16'h110 + 16'h40 * c, 32'h1234_5678);
        axi_write(16'h114 + 16'h40 * c, 32'h1234_5678);
        axi_write(16'h100 + 16'h40 * c, 32'h0303_0F01);
        for (int o = 0; o < 'h24; o += 4) read_check(16'(16'h100 + 16'h40 * c + o));
        check_outputs();
        // Clearing enable closes the context like an abort.
        axi_write(16'h100 + 16'h40 * c, 32'h0);
        check_outputs();
      end
    end
    // Abort command on every context, and a write of zero that aborts nothing.
    for (int k = 0; k < NumCtx; k++) axi_write(16'h118 + 16'h40 * k, 32'h1);
    axi_write(16'h118, 32'h0);
    repeat (2) @(posedge clk);
    check_outputs();
    axi_write(16'h010, 32'hFF);
  endtask

  task automatic test_osd();
    events_t e;
    bit [31:0] patterns[5] = '{32'h1, 32'h2, 32'h3, 32'hFFFF_FFFC, 32'hFFFF_FFFF};
    read_check(16'h03C);
    foreach (patterns[i]) begin
      axi_write(16'h03C, patterns[i], 4'(i), i % 3);
      read_check(16'h03C);
      check_outputs();
    end
    // Outcomes count with the window event only, cycles on their own.
    e = '0;
    e.osd_window = 1;
    e.osd_solved = 1;
    pulse_events(e, '0, '0, 0, 0, 0);
    e.window = 1;
    pulse_events(e, '0, '0, 0, 0, 0);
    e = '0;
    e.window = 1;
    e.osd_window = 1;
    e.osd_overflow = 1;
    pulse_events(e, '0, '0, 0, 0, 0);
    e.osd_overflow = 0;
    e.osd_failed = 1;
    pulse_events(e, '0, '0, 0, 0, 0);
    e = '0;
    e.osd_cycle = 1;
    repeat (3) pulse_events(e, '0, '0, 0, 0, 0);
    for (int a = 16'h0A0; a < 16'h0B4; a += 4) read_check(16'(a));
    read_check(16'h068);
    check("OSD_WINDOWS after the directed events", counter_m[15], 3);
    check("OSD_CYCLES after the directed events", counter_m[19], 3);
    axi_write(16'h03C, 32'h0);
    check_outputs();
  endtask

  task automatic test_status_inputs();
    for (int c = 0; c < NumCtx; c++) begin
      status[c].open = 1'($urandom);
      status[c].last_error = 3'($urandom);
      status[c].expected_round = 16'($urandom);
      status[c].win_seq = 16'($urandom);
      status[c].exp_tag = 4'($urandom);
    end
    for (int c = 0; c < NumCtx; c++) begin
      read_check(16'h11C + 16'h40 * c);
      read_check(16'h120 + 16'h40 * c);
    end
  endtask

  task automatic table_data(input bit [31:0] data);
    axi_write(16'h02C, data);
  endtask

  task automatic test_table_window();
    // Walk a few entries of every table across the entry boundary.
    for (int id = 0; id < 13; id++) begin
      int wpe;
      wpe = words_per_entry(id);
      axi_write(16'h020, id);
      axi_write(16'h024, 16'hFFFE - id);
      axi_write(16'h028, 0);
      for (int k = 0; k < 2 * wpe + 3; k++) begin
        table_data($urandom);
        if (k % 17 == 0) begin
          read_check(16'h024);
          read_check(16'h028);
        end
      end
      read_check(16'h024);
      read_check(16'h028);
      read_check(16'h010);
    end
    // A word index past the entry is ignored.
    axi_write(16'h020, 3);
    axi_write(16'h028, 1);
    table_data(32'h1);
    read_check(16'h010);
    read_check(16'h028);
    axi_write(16'h010, 32'hFF);
    // Restarting an entry at word 0, and the template directory itself.
    axi_write(16'h020, 1);
    for (int t = 0; t < 16; t++) begin
      axi_write(16'h024, t);
      axi_write(16'h028, 0);
      table_data($urandom);
      if (t % 3 == 0) begin
        axi_write(16'h028, 0);
        table_data($urandom);
      end
      table_data($urandom);
    end
    axi_write(16'h024, 16);
    table_data(32'hDEAD_BEEF);
    table_data(32'hFEED_F00D);
    // Odd parity data patterns on the bus.
    axi_write(16'h020, 9);
    for (int k = 0; k < 40; k++) table_data(32'h1 << (k % 32) | (k > 31 ? 32'h8000_0001 : 0));
    repeat (2) @(posedge clk);
    check_outputs();
  endtask

  task automatic test_counters();
    events_t e;
    for (int k = 0; k < 300; k++) begin
      events_t cmt, sch;
      cmt = random_events();
      sch = random_events();
      // Legs, the unconverged flag and the post-processor events come from the engine alone.
      cmt.legs = 0;
      cmt.unconverged = 0;
      sch.legs = 0;
      sch.unconverged = 0;
      {cmt.osd_window, cmt.osd_solved, cmt.osd_overflow, cmt.osd_failed, cmt.osd_cycle} = '0;
      {sch.osd_window, sch.osd_solved, sch.osd_overflow, sch.osd_failed, sch.osd_cycle} = '0;
      pulse_events(random_events(), cmt, sch, 1'($urandom), 1'($urandom), 16'($urandom),
                   $urandom_range(1, 3), $urandom_range(1, 4), 1'($urandom));
      if (k % 50 == 0) begin
        for (int a = 16'h040; a < 16'h07C; a += 4) read_check(16'(a));
        for (int a = 16'h0A0; a < 16'h0B4; a += 4) read_check(16'(a));
        read_check(16'h030);
        read_check(16'h010);
      end
      if (k == 120) axi_write(16'h030, 0);
    end
    for (int a = 16'h040; a < 16'h07C; a += 4) read_check(16'(a));
    for (int a = 16'h0A0; a < 16'h0B4; a += 4) read_check(16'(a));
    read_check(16'h030);
    axi_write(16'h030, 32'hFFFF_FFFF);
    read_check(16'h030);
    e = '0;
    e.parity_error = 1;
    e.parity_table = TblObs;
    e.parity_entry = 16'h0BAD;
    pulse_events('0, e, '0, 0, 0, 0);
    read_check(16'h030);
  endtask


  // STRUCTURAL GRANT AND DMA TABLE WORDS
  always @(posedge clk) if (grant_follows) grant_in <= rst_n && struct_req;

  always @(posedge clk) begin
    if (rst_n && dma_tbl_valid && dma_tbl_ready) tbl_expected.push_back(dma_tbl);
  end

  task automatic set_struct(input bit on);
    axi_write(16'h008, {30'd0, on, corr_m});
    repeat (3) @(posedge clk);
  endtask

  task automatic window_event(input bit form, input bit fbank, input bit done, input bit dbank);
    @(negedge clk);
    form_valid = form;
    form_bank  = fbank;
    done_valid = done;
    done_bank  = dbank;
    @(negedge clk);
    form_valid = 0;
    done_valid = 0;
    if (form) hold_m[fbank]++;
    if (done) hold_m[dbank]--;
  endtask

  task automatic enable_ctx(input int c, input bit on);
    if (on) begin
      axi_write(16'(16'h104 + 16'h40 * c), {8'd0, 8'd1, 6'd0, 10'd64});
      axi_write(16'(16'h100 + 16'h40 * c), 32'h0201_0101);
    end else begin
      axi_write(16'(16'h100 + 16'h40 * c), 32'h0);
    end
  endtask

  task automatic test_refused_writes();
    bit [31:0] d;
    // Structural tables outside and inside the grant; the window moves either way.
    set_struct(0);
    axi_write(16'h020, 3);
    axi_write(16'h024, 5);
    axi_write(16'h028, 0);
    table_data(32'h1234);
    read_check(16'h024);
    read_check(16'h010);
    set_struct(1);
    read_check(16'h034);
    table_data(32'h5678);
    read_check(16'h024);
    // The scheduler holds the grant back.
    grant_follows = 0;
    @(negedge clk);
    grant_in = 0;
    read_check(16'h034);
    table_data(32'h9ABC);
    @(negedge clk);
    grant_in = 1;
    read_check(16'h034);
    table_data(32'hDEF0);
    grant_follows = 1;
    axi_write(16'h010, 32'hFF);
    // A refused first word drops the rest of its entry.
    set_struct(0);
    axi_write(16'h020, 2);
    axi_write(16'h024, 7);
    axi_write(16'h028, 0);
    table_data(32'h1111);
    set_struct(1);
    table_data(32'h2222);
    read_check(16'h024);
    read_check(16'h010);
    table_data(32'h3333);
    table_data(32'h4444);
    axi_write(16'h020, 1);
    axi_write(16'h024, 3);
    table_data(32'h5555);
    set_struct(0);
    table_data(32'h6666);
    set_struct(1);
    axi_write(16'h028, 0);
    table_data(32'h7777);
    table_data(32'h8888);
    axi_write(16'h010, 32'hFF);
    // Banked tables: a bank selected by an enabled context is in use.
    enable_ctx(1, 1);
    for (int id = 6; id <= 10; id++) begin
      axi_write(16'h020, id);
      axi_write(16'h024, 0);
      axi_write(16'h028, 0);
      table_data($urandom);
      axi_write(16'h020, 32'h100 | id);
      axi_write(16'h028, 0);
      table_data($urandom);
    end
    read_check(16'h010);
    enable_ctx(1, 0);
    axi_write(16'h020, 8);
    table_data($urandom);
    // Windows holding a bank, and a formation meeting a result in one cycle.
    window_event(1, 1, 0, 0);
    window_event(1, 1, 0, 0);
    window_event(1, 0, 1, 1);
    window_event(1, 1, 1, 1);
    axi_write(16'h020, 32'h108);
    table_data($urandom);
    axi_write(16'h020, 32'h008);
    table_data($urandom);
    window_event(0, 0, 1, 0);
    window_event(0, 0, 1, 1);
    axi_write(16'h020, 32'h108);
    table_data($urandom);
    check("bank counts back to zero", hold_m[0] + hold_m[1], 0);
    axi_read(16'h010, d);
    check("table_refused raised", d[3], 1);
    axi_write(16'h010, 32'hFF);

    // The release comes in the cycle after the last beat. A write whose handshake comes with
    // that beat is decided in the release cycle and refused, and a write whose handshake comes
    // in the release cycle is stored.
    window_event(1, 0, 0, 0);
    axi_write(16'h020, 32'h009);
    fork
      table_data($urandom);
      begin
        repeat (2) @(negedge clk);
        done_valid = 1;
        done_bank  = 0;
        @(negedge clk);
        done_valid = 0;
      end
    join
    hold_m[0]--;
    read_check(16'h010);
    check("write with the last beat refused", irq_status_m[3], 1);
    axi_write(16'h010, 32'hFF);

    window_event(1, 0, 0, 0);
    fork
      table_data($urandom);
      begin
        @(negedge clk);
        done_valid = 1;
        done_bank  = 0;
        @(negedge clk);
        done_valid = 0;
        hold_m[0]--;
      end
    join
    read_check(16'h010);
    check("write after the last beat stored", irq_status_m[3], 0);
    check("bank counts back to zero", hold_m[0] + hold_m[1], 0);

    repeat (2) @(posedge clk);
    check_outputs();
  endtask

  // DESCRIPTORS
  task automatic push_desc(input bit [1:0] kind, input int table_id, input bit bank,
                           input bit [7:0] mask, input int first, input int count,
                           input bit [31:0] addr, input bit accepted = 1);
    axi_write(16'h080, {mask, 7'd0, bank, 3'd0, 5'(table_id), 6'd0, kind});
    axi_write(16'h084, {16'(count), 16'(first)});
    axi_write(16'h088, addr);
    axi_write(16'h08C, 0);
    if (accepted) seq_m++;
    else irq_status_m[7] = 1;
  endtask

  // Expect a completion of the descriptor pushed last but n.
  task automatic expect_done(input desc_status_e status, input int back = 0);
    comp_expected.push_back('{status: status, seq: 16'(seq_m - 1 - back)});
    comp_m++;
    irq_status_m[6] = 1;
  endtask

  task automatic settle();
    repeat (12) @(posedge clk);
  endtask

  task automatic drain_done();
    int n;
    n = comp_expected.size();
    for (int k = 0; k < n; k++) read_check(16'h090);
    read_check(16'h090);
  endtask

  // Serve one load: check the request, write its words, answer with or without an error.
  // Writes carry 1 to 4 words at random, or with full_lanes 3 words and then 4 words per write.
  task automatic dma_serve(input int table_id, input bit bank, input int first, input int count,
                           input bit [31:0] addr, input bit error, input int words,
                           input bit hold_done = 0, input bit full_lanes = 0);
    int k;
    int wpe;
    int guard;
    guard = 0;
    while (!dma_req_valid && guard < 100) begin
      @(posedge clk);
      guard++;
    end
    check("DMA request raised", dma_req_valid, 1);
    check("DMA table", dma_req.table_id, table_id);
    check("DMA bank", dma_req.bank, bank);
    check("DMA first entry", dma_req.first, first);
    check("DMA words per entry", dma_req.entry_words, words_per_entry(table_id));
    check("DMA total words", dma_req.total_words, count * words_per_entry(table_id));
    check("DMA address", dma_req.addr, addr);
    load_active_m = 1;
    struct_load_m = table_id < 6;
    running_m = 1;
    @(negedge clk);
    dma_req_ready = 1;
    @(negedge clk);
    dma_req_ready = 0;
    check("DMA request taken", dma_req_valid, 0);
    wpe = words_per_entry(table_id);
    k = 0;
    while (k < words) begin
      int lanes;
      lanes = full_lanes ? ((k == 0) ? 3 : 4) : $urandom_range(4, 1);
      if (lanes > words - k) lanes = words - k;
      dma_tbl = '0;
      dma_tbl_valid = 1;
      dma_tbl.table_id = tbl_id_e'(table_id);
      dma_tbl.bank = bank;
      for (int j = 0; j < lanes; j++) begin
        dma_tbl.valid[j] = 1'b1;
        dma_tbl.lane[j].entry = 16'(first + (k + j) / wpe);
        dma_tbl.lane[j].word = 7'((k + j) % wpe);
        dma_tbl.lane[j].last = ((k + j) % wpe) == wpe - 1;
        dma_tbl.lane[j].data = $urandom;
        dma_tbl.lane[j].parity = ^dma_tbl.lane[j].data;
        tmpl_model(table_id, first + (k + j) / wpe, (k + j) % wpe, dma_tbl.lane[j].data);
      end
      @(negedge clk);
      check("DMA word taken", dma_tbl_ready, 1);
      dma_tbl_valid = 0;
      if (k % 3 == 1) @(negedge clk);
      k += lanes;
    end
    if (!hold_done) dma_finish(error);
  endtask

  task automatic dma_finish(input bit error);
    @(negedge clk);
    dma_done_valid = 1;
    dma_done_error = error;
    @(negedge clk);
    dma_done_valid = 0;
    dma_done_error = 0;
    load_active_m  = 0;
    struct_load_m  = 0;
    if (error) irq_status_m[5] = 1;
    running_m = 0;
  endtask

  task automatic test_descriptors();
    set_struct(1);
    // Refused loads, one rule each
    push_desc(2'd0, 9, 0, 0, 0, 1, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd3, 9, 0, 0, 0, 1, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 11, 0, 0, 0, 1, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 9, 0, 0, 0, 0, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 9, 0, 0, 0, 1, 32'h8);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 1, 0, 0, 15, 2, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 9, 0, 0, 60, 5, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 6, 0, 0, 4, 2, 32'h0);
    expect_done(DescStatusRefused);
    enable_ctx(2, 1);
    push_desc(2'd1, 9, 0, 0, 0, 1, 32'h0);
    expect_done(DescStatusRefused);
    enable_ctx(2, 0);
    set_struct(0);
    push_desc(2'd1, 3, 0, 0, 0, 1, 32'h0);
    expect_done(DescStatusRefused);
    settle();
    irq_status_m[3] = 1;
    read_check(16'h034);
    read_check(16'h010);
    drain_done();
    read_check(16'h034);
    axi_write(16'h010, 32'hFF);
    // Loads handed to the DMA, with window writes refused while they run
    push_desc(2'd1, 9, 1, 0, 3, 5, 32'h0000_1000);
    dma_serve(9, 1, 3, 5, 32'h0000_1000, 0, 5, 1);
    axi_write(16'h020, 32'h009);
    table_data(32'hABCD);
    read_check(16'h034);
    dma_finish(0);
    expect_done(DescStatusDone);
    set_struct(1);
    push_desc(2'd1, 0, 0, 0, 2, 3, 32'hFFFF_FF00);
    dma_serve(0, 0, 2, 3, 32'hFFFF_FF00, 0, 3 * 81);
    expect_done(DescStatusDone);
    // Template directory in full writes, entries ending in lanes 0 and 2
    push_desc(2'd1, 1, 0, 0, 3, 9, 32'h0000_0400);
    dma_serve(1, 0, 3, 9, 32'h0000_0400, 0, 18, 0, 1);
    expect_done(DescStatusDone);
    settle();
    check_outputs();
    push_desc(2'd1, 6, 1, 0, 0, 5, 32'h0000_0010);
    dma_serve(6, 1, 0, 5, 32'h0000_0010, 0, 7);
    expect_done(DescStatusDone);
    settle();
    drain_done();
    // A failed load marks its bank until a later load succeeds.
    push_desc(2'd1, 10, 1, 0, 0, 256, 32'h0000_2000);
    dma_serve(10, 1, 0, 256, 32'h0000_2000, 1, 3);
    expect_done(DescStatusError);
    push_desc(2'd2, 0, 1, 8'h03, 0, 0, 32'h0);
    expect_done(DescStatusRefused);
    push_desc(2'd1, 8, 0, 0, 0, 1, 32'h0);
    dma_serve(8, 0, 0, 1, 32'h0, 1, 1);
    expect_done(DescStatusError);
    push_desc(2'd1, 7, 1, 0, 0, 2, 32'h0000_3000);
    dma_serve(7, 1, 0, 2, 32'h0000_3000, 0, 2);
    expect_done(DescStatusDone);
    settle();
    for (int c = 0; c < NumCtx; c++) check("no swap yet", tbl_bank[c], 0);
    push_desc(2'd2, 0, 1, 8'hF5, 0, 0, 32'h0);
    expect_done(DescStatusDone);
    settle();
    for (int c = 0; c < NumCtx; c++) tblbank_m[c] = (c == 0 || c == 2);
    for (int c = 0; c < NumCtx; c++) check("swapped bank", tbl_bank[c], tblbank_m[c]);
    for (int c = 0; c < NumCtx; c++) read_check(16'(16'h124 + 16'h40 * c));
    // Bank 0 failed, so a swap to it is refused, raises table_refused and the contexts keep bank 1.
    axi_write(16'h010, 32'hFF);
    read_check(16'h010);
    push_desc(2'd2, 0, 0, 8'hFF, 0, 0, 32'h0);
    expect_done(DescStatusRefused);
    irq_status_m[3] = 1;
    settle();
    for (int c = 0; c < NumCtx; c++) check("refused swap", tbl_bank[c], tblbank_m[c]);
    read_check(16'h010);
    check_outputs();
    drain_done();
    push_desc(2'd1, 8, 0, 0, 0, 1, 32'h0);
    dma_serve(8, 0, 0, 1, 32'h0, 0, 1);
    expect_done(DescStatusDone);
    axi_write(16'h010, 32'hFF);
    push_desc(2'd2, 0, 0, 8'hFF, 0, 0, 32'h0);
    expect_done(DescStatusDone);
    settle();
    read_check(16'h010);
    for (int c = 0; c < NumCtx; c++) tblbank_m[c] = 0;
    for (int c = 0; c < NumCtx; c++) check("swapped back", tbl_bank[c], 0);
    drain_done();
    // Unknown kinds are refused with table_refused, one at a time.
    for (int kind = 0; kind < 4; kind += 3) begin
      axi_write(16'h010, 32'hFF);
      push_desc(2'(kind), 9, 0, 0, 0, 1, 32'h0);
      expect_done(DescStatusRefused);
      irq_status_m[3] = 1;
      settle();
      read_check(16'h010);
      check_outputs();
      drain_done();
    end
    // Staging registers read back
    for (int a = 16'h080; a <= 16'h090; a += 4) read_check(16'(a));
    axi_write(16'h010, 32'hFF);
    check_outputs();
  endtask

  task automatic test_desc_full();
    // A load held by the DMA keeps sixteen descriptors waiting behind it.
    push_desc(2'd1, 8, 1, 0, 0, 1, 32'h0);
    repeat (6) @(posedge clk);
    running_m = 1;
    for (int k = 0; k < 16; k++) begin
      push_desc(2'd2, 0, 0, 8'h00, 0, 0, 32'h0);
      waiting_m++;
    end
    push_desc(2'd2, 0, 0, 8'h00, 0, 0, 32'h0, 0);
    read_check(16'h034);
    read_check(16'h010);
    dma_serve(8, 1, 0, 1, 32'h0, 0, 1);
    // Sixteen completions fill the completion queue, and the last swap waits for room.
    for (int k = 16; k >= 0; k--) expect_done(DescStatusDone, k);
    comp_m = 16;
    waiting_m = 1;
    running_m = 0;
    repeat (60) @(posedge clk);
    read_check(16'h034);
    read_check(16'h090);
    comp_m = 16;
    waiting_m = 0;
    repeat (12) @(posedge clk);
    read_check(16'h034);
    drain_done();
    read_check(16'h034);
    read_check(16'h010);
    axi_write(16'h010, 32'hFF);
  endtask

  task automatic test_grant_hold();
    set_struct(1);
    push_desc(2'd1, 3, 0, 0, 0, 4, 32'h0000_0040);
    dma_serve(3, 0, 0, 4, 32'h0000_0040, 0, 4, 1);
    // Clearing the request leaves the grant up until the load ends.
    axi_write(16'h008, 32'h0);
    repeat (3) @(posedge clk);
    check("request held during the load", struct_req, 1);
    read_check(16'h034);
    read_check(16'h008);
    axi_write(16'h020, 32'h004);
    table_data(32'h1);
    dma_finish(0);
    expect_done(DescStatusDone);
    repeat (2) @(posedge clk);
    check("request dropped after the load", struct_req, 0);
    read_check(16'h034);
    // A structural load with the request still set keeps it after the load.
    set_struct(1);
    push_desc(2'd1, 5, 0, 0, 10, 2, 32'h0000_0080);
    dma_serve(5, 0, 10, 2, 32'h0000_0080, 0, 2);
    expect_done(DescStatusDone);
    repeat (3) @(posedge clk);
    check("request kept", struct_req, 1);
    read_check(16'h034);
    set_struct(0);
    check("request cleared", struct_req, 0);
    settle();
    drain_done();
    axi_write(16'h010, 32'hFF);
    check_outputs();
  endtask

  task automatic test_parity_capture();
    events_t eng, cmt;
    axi_write(16'h030, 0);
    // Engine and commit errors of one cycle both count, and the engine's is captured.
    eng = '0;
    eng.parity_error = 1;
    eng.parity_table = TblGraph;
    eng.parity_entry = 16'd5;
    cmt = '0;
    cmt.parity_error = 1;
    cmt.parity_table = TblObs;
    cmt.parity_entry = 16'd9;
    pulse_events(eng, cmt, '0, 0, 0, 0, 2, 1);
    read_check(16'h030);
    axi_write(16'h030, 0);
    // Commit before the prior generator
    pulse_events('0, cmt, '0, 0, 1, 16'h0077, 1, 3);
    read_check(16'h030);
    axi_write(16'h030, 0);
    // Two reports of the prior generator alone
    pulse_events('0, '0, '0, 0, 1, 16'h0042, 1, 2);
    read_check(16'h030);
    // Later errors count but keep the first.
    pulse_events(eng, '0, '0, 0, 1, 16'h0043, 1, 1);
    read_check(16'h030);
    read_check(16'h010);
    axi_write(16'h010, 32'hFF);
  endtask

  // TBL_ERR WRITES AGAINST PARITY REPORTS
  // sources: 0 prior generator, 1 commit, 2 engine, 3 all three in one cycle
  function automatic void parity_report(input int source, output events_t eng,
                                        output events_t cmt, output bit pg, output int cmt_count,
                                        output int pg_count);
    eng = '0;
    cmt = '0;
    pg = source == 0 || source == 3;
    cmt_count = (source == 3) ? 3 : 2;
    pg_count = (source == 3) ? 2 : 4;
    if (source == 2 || source == 3) begin
      eng.parity_error = 1;
      eng.parity_table = TblGraph;
      eng.parity_entry = 16'h0E11;
    end
    if (source == 1 || source == 3) begin
      cmt.parity_error = 1;
      cmt.parity_table = TblObs;
      cmt.parity_entry = 16'h0C22;
    end
  endfunction

  task automatic drive_parity_report(input int source, input bit on);
    events_t eng, cmt;
    bit pg;
    int cmt_count, pg_count;
    parity_report(source, eng, cmt, pg, cmt_count, pg_count);
    eng_events = on ? eng : '0;
    cmt_events = on ? cmt : '0;
    pg_parity_valid = on && pg;
    pg_parity_entry = 16'h0433;
    cmt_parity_count = 2'(cmt_count);
    pg_parity_count = 3'(pg_count);
  endtask

  function automatic void model_parity_report(input int source);
    events_t eng, cmt;
    bit pg;
    int cmt_count, pg_count;
    parity_report(source, eng, cmt, pg, cmt_count, pg_count);
    parity_model(eng, cmt, pg, 16'h0433, cmt_count, pg_count);
  endfunction

  // Edges count from the call. With both channels ready the write is taken at edge 2 (order 2)
  // or 3 (one channel a cycle ahead of the other), and the report lands at that edge plus offset.
  task automatic tbl_err_write_meets_report(input int order, input bit [1:0] low,
                                            input bit [31:0] data, input bit [3:0] strb,
                                            input int offset, input int source);
    int aw_edge, w_edge, taken, report_edge;
    int aw_at, w_at;
    bit aw_done, w_done;
    aw_edge = (order == 1) ? 3 : 2;
    w_edge = (order == 0) ? 3 : 2;
    taken = (aw_edge > w_edge) ? aw_edge : w_edge;
    report_edge = taken + offset;
    aw_done = 0;
    w_done = 0;
    aw_at = 0;
    w_at = 0;

    @(negedge clk);
    for (int e = 1; !(aw_done && w_done) || e <= report_edge; e++) begin
      awvalid = !aw_done && e >= aw_edge;
      awaddr  = awvalid ? (16'h030 | 16'(low)) : 16'hFFFF;
      wvalid  = !w_done && e >= w_edge;
      wdata   = wvalid ? data : ~data;
      wstrb   = strb;
      drive_parity_report(source, e == report_edge);
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        aw_at   = e;
      end
      if (wvalid && wready) begin
        w_done = 1;
        w_at   = e;
      end
      @(negedge clk);
      if (e > 100) begin
        $error("TBL_ERR write handshake hung");
        errors++;
        break;
      end
    end
    awvalid = 0;
    wvalid  = 0;
    drive_parity_report(source, 0);
    bready = 1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 0;
    check("TBL_ERR write taken at its planned edge", (aw_at > w_at) ? aw_at : w_at, taken);

    // A report in the write's cycle is recorded after the clear.
    if (offset < 0) begin
      model_parity_report(source);
      model_write(16'h030 | 16'(low), data, strb);
    end else begin
      model_write(16'h030 | 16'(low), data, strb);
      model_parity_report(source);
    end
  endtask

  task automatic test_tbl_err_meet();
    bit [1:0] lows[4] = '{0, 0, 3, 1};
    bit [31:0] datas[4] = '{32'h0, 32'hFFFF_FFFF, 32'h5A5A_A5A5, 32'h0001_00FF};
    bit [3:0] strbs[4] = '{4'hF, 4'hF, 4'h0, 4'h6};
    int offsets[$];
    offsets = '{-1, 1};
    if ($test$plusargs("tbl_err_same_cycle")) offsets = '{-1, 0, 1};
    axi_write(16'h014, 32'h2);
    foreach (offsets[i]) begin
      for (int order = 0; order < 3; order++) begin
        for (int kind = 0; kind < 4; kind++) begin
          bit [31:0] d;
          string where;
          int held;
          where = $sformatf("order %0d, write kind %0d, report offset %0d", order, kind,
                            offsets[i]);

          // Clear, then hold nothing, one earlier error, or a saturated count.
          axi_write(16'h030, 0);
          axi_write(16'h010, 32'hFF);
          held = (order + kind + offsets[i] + 1) % 3;
          if (held == 1) pulse_events('0, '0, '0, 0, 1, 16'h0777, 1, 1);
          if (held == 2) repeat (64) pulse_events('0, '0, '0, 0, 1, 16'h0777, 1, 4);
          axi_write(16'h010, 32'hFF);
          read_check(16'h030);

          tbl_err_write_meets_report(order, lows[kind], datas[kind], strbs[kind], offsets[i],
                                     (order + kind) % 4);
          axi_read(16'h030, d);
          check({"TBL_ERR, ", where}, d, model_read(16'h030));
          axi_read(16'h010, d);
          check({"IRQ_STATUS.parity_error, ", where}, d[1], 1);
          check({"IRQ_STATUS, ", where}, d, model_read(16'h010));
          check_outputs();
        end
      end
    end
    axi_write(16'h010, 32'hFF);
    axi_write(16'h014, 32'h0);
    check_outputs();
  endtask

  // IRQ_STATUS CLEARS AGAINST EVENTS
  // kinds: 0 bad packet, 1 parity error, 2 graph error
  task automatic irq_event(input int kind, input bit on);
    drive_parity_report(0, on && kind == 1);
    bad_packet = on && kind == 0;
    if (on && kind == 2) eng_events.graph_error = 1;
  endtask

  function automatic void model_irq_event(input int kind);
    if (kind == 0) begin
      counter_m[1]++;
      irq_status_m[0] = 1;
    end
    if (kind == 1) model_parity_report(0);
    if (kind == 2) irq_status_m[2] = 1;
  endfunction

  // Edges count from the call as in tbl_err_write_meets_report.
  task automatic irq_clear_meets_event(input int order, input bit [31:0] data, input int offset,
                                       input int kind);
    int aw_edge, w_edge, taken, event_edge;
    int aw_at, w_at;
    bit aw_done, w_done;
    aw_edge = (order == 1) ? 3 : 2;
    w_edge = (order == 0) ? 3 : 2;
    taken = (aw_edge > w_edge) ? aw_edge : w_edge;
    event_edge = taken + offset;
    aw_done = 0;
    w_done = 0;
    aw_at = 0;
    w_at = 0;

    @(negedge clk);
    for (int e = 1; !(aw_done && w_done) || e <= event_edge; e++) begin
      awvalid = !aw_done && e >= aw_edge;
      awaddr  = awvalid ? 16'h010 : 16'hFFFF;
      wvalid  = !w_done && e >= w_edge;
      wdata   = wvalid ? data : ~data;
      wstrb   = 4'hF;
      irq_event(kind, e == event_edge);
      @(posedge clk);
      if (awvalid && awready) begin
        aw_done = 1;
        aw_at   = e;
      end
      if (wvalid && wready) begin
        w_done = 1;
        w_at   = e;
      end
      @(negedge clk);
      if (e > 100) begin
        $error("IRQ_STATUS write handshake hung");
        errors++;
        break;
      end
    end
    awvalid = 0;
    wvalid  = 0;
    irq_event(kind, 0);
    bready = 1;
    do @(posedge clk); while (!bvalid);
    @(negedge clk);
    bready = 0;
    check("IRQ_STATUS write taken at its planned edge", (aw_at > w_at) ? aw_at : w_at, taken);

    // An event in the write's cycle or later keeps its bit set.
    if (offset < 0) begin
      model_irq_event(kind);
      model_write(16'h010, data, 4'hF);
    end else begin
      model_write(16'h010, data, 4'hF);
      model_irq_event(kind);
    end
  endtask

  task automatic test_irq_clear_meet();
    bit [31:0] datas[3] = '{32'h1, 32'h2, 32'h4};
    axi_write(16'h014, 32'h7);
    foreach (datas[kind]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        for (int order = 0; order < 3; order++) begin
          string where;
          bit [31:0] d;
          where = $sformatf("order %0d, event kind %0d, event offset %0d", order, kind, offset);

          // Set the bit first, then clear it against a new event.
          axi_write(16'h030, 0);
          irq_event(kind, 1);
          @(negedge clk);
          irq_event(kind, 0);
          model_irq_event(kind);
          read_check(16'h010);

          irq_clear_meets_event(order, (order == 2) ? 32'hFF : datas[kind], offset, kind);
          axi_read(16'h010, d);
          check({"IRQ_STATUS, ", where}, d, model_read(16'h010));
          read_check(16'h030);
          read_check(16'h044);
          check_outputs();
          axi_write(16'h010, 32'hFF);
        end
      end
    end
    axi_write(16'h030, 0);
    axi_write(16'h014, 32'h0);
    check_outputs();
  endtask

  // Reset lands at each cycle of a swap's run, and the block answers in the first cycle after.
  task automatic test_reset_mid_swap();
    for (int k = 0; k < 5; k++) begin
      push_desc(2'd2, 0, 1, 8'hFF, 0, 0, 32'h0);
      repeat (k) @(posedge clk);
      #2 rst_n = 0;
      repeat (2) @(posedge clk);
      #1;
      for (int c = 0; c < NumCtx; c++) check("bank in reset", tbl_bank[c], 0);
      check("request in reset", struct_req, 0);
      check("DMA table ready in reset", dma_tbl_ready, 0);
      check("DMA request in reset", dma_req_valid, 0);
      model_reset();
      foreach (abort_seen[c]) begin
        abort_seen[c] = 0;
        abort_expected[c] = 0;
      end
      tbl_expected.delete();
      @(negedge clk);
      awvalid = 1;
      awaddr  = 16'h080;
      wvalid  = 1;
      wdata   = 32'h0001_0002;
      arvalid = 1;
      araddr  = 16'h124;
      bready  = 1;
      rready  = 1;
      rst_n   = 1;
      @(posedge clk);
      check("awready first cycle", awready, 1);
      check("arready first cycle", arready, 1);
      @(negedge clk);
      awvalid = 0;
      wvalid  = 0;
      arvalid = 0;
      repeat (4) @(posedge clk);
      @(negedge clk);
      bready = 0;
      rready = 0;
      model_write(16'h080, 32'h0001_0002, 4'hF);
      for (int c = 0; c < NumCtx; c++) check("bank after reset", tbl_bank[c], 0);
      read_check(16'h034);
      read_check(16'h080);
      read_check(16'h090);
      for (int c = 0; c < NumCtx; c++) read_check(16'(16'h124 + 16'h40 * c));
    end
  endtask

  initial begin
    model_reset();
    test_reset_and_first_cycle();
    check_all();
    check_outputs();
    test_access_types();
    test_osd();
    test_status_inputs();
    test_irq();
    test_config();
    set_struct(1);
    test_table_window();
    test_counters();
    test_refused_writes();
    test_descriptors();
    test_desc_full();
    test_grant_hold();
    test_parity_capture();
    test_tbl_err_meet();
    test_irq_clear_meet();
    check_all();
    check_outputs();
    test_reset_mid_swap();
    check_all();
    check_outputs();
    // Reset again in the middle of a write and read the block back to its reset values.
    fork
      axi_write(16'h01C, 32'h9);
      begin
        @(posedge clk);
        #2 rst_n = 0;
      end
    join_any
    disable fork;
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    repeat (3) @(posedge clk);
    model_reset();
    foreach (abort_seen[c]) begin
      abort_seen[c] = 0;
      abort_expected[c] = 0;
    end
    tbl_expected.delete();
    status = '0;
    @(negedge clk);
    rst_n = 1;
    check_all();
    check_outputs();
    if (errors != 0) $fatal(1, "FAIL tb_regs: %0d errors", errors);
    $display("%0d checks, %0d cycles", checks, cycle);
    $display("PASS tb_regs");
    $finish;
  end

endmodule
