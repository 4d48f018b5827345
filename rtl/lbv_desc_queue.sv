// Descriptor queue: staging registers, descriptor and completion FIFOs, load checks and swaps.
module lbv_desc_queue
  import lbv_pkg::*;
#(
    parameter int unsigned NumCtx = 8,
    parameter int unsigned NumRecords = 768,
    parameter int unsigned MechEntries = 32768,
    parameter int unsigned ObsEntries = 4096,
    parameter int unsigned BndEntries = 4096,
    parameter int unsigned SchedEntries = 65536,
    parameter int unsigned NumSchedules = 256,
    localparam int unsigned RegAddrW = 14,
    localparam int unsigned CountW = $clog2(DescDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // register writes
    input logic                reg_wr_valid,
    input logic [RegAddrW-1:0] reg_wr_addr,
    input logic [        31:0] reg_wr_data,

    // register reads
    input  logic              done_pop,     // DESC_DONE read
    output logic [      31:0] desc0_value,
    output logic [      31:0] desc1_value,
    output logic [      31:0] desc2_value,
    output logic [      31:0] done_value,
    output logic              running,
    output logic [CountW-1:0] waiting,
    output logic [CountW-1:0] completions,

    // table banks and structural grant
    input  logic [       1:0] tbl_dq_bank_in_use,
    input  logic              struct_grant,
    output logic              dq_tbl_load_active,
    output logic              dq_tbl_struct_load,
    output logic              dq_tbl_swap_valid,
    output logic              dq_tbl_swap_bank,
    output logic [MaxCtx-1:0] dq_tbl_swap_mask,

    // DMA
    output logic     dq_dma_req_valid,
    input  logic     dq_dma_req_ready,
    output dma_req_t dq_dma_req,
    input  logic     dma_dq_done_valid,
    input  logic     dma_dq_done_error,

    // interrupt events
    output logic irq_table_refused,
    output logic irq_dma_error,
    output logic irq_desc_done,
    output logic irq_desc_full
);

  localparam logic [RegAddrW-1:0] AddrDesc0 = 14'h020;
  localparam logic [RegAddrW-1:0] AddrDesc1 = 14'h021;
  localparam logic [RegAddrW-1:0] AddrDesc2 = 14'h022;
  localparam logic [RegAddrW-1:0] AddrDescPush = 14'h023;
  localparam int unsigned PtrW = $clog2(DescDepth);
  localparam int unsigned CtxMaskW = (NumCtx < MaxCtx) ? NumCtx : MaxCtx;

  typedef enum logic [2:0] {
    StIdle,
    StCheck,
    StRequest,
    StLoad,
    StComplete
  } dq_state_e;

  function automatic logic [6:0] table_words(input logic [4:0] table_id);
    case (table_id)
      TblGraph:                                                          return 7'(GraphRecWords);
      TblTmplDir:                                                        return 7'd2;
      TblMech:                                                           return 7'd2;
      TblLeg:                                                            return 7'd33;
      TblColCmt, TblObs, TblBnd, TblSched, TblSchedDir, TblPwl, TblHeat: return 7'd1;
      default:                                                           return 7'd0;
    endcase
  endfunction

  function automatic logic [16:0] table_size(input logic [4:0] table_id);
    case (table_id)
      TblGraph:           return 17'(NumRecords);
      TblTmplDir:         return 17'(MaxTemplates);
      TblMech, TblColCmt: return 17'(MechEntries);
      TblObs:             return 17'(ObsEntries);
      TblBnd:             return 17'(BndEntries);
      TblLeg:             return 17'(MaxLegs);
      TblSched:           return 17'(SchedEntries);
      TblSchedDir:        return 17'(NumSchedules);
      TblPwl:             return 17'd64;
      TblHeat:            return 17'd256;
      default:            return 17'd0;
    endcase
  endfunction

  // STAGING REGISTERS
  logic [ 1:0] stage_kind_q;
  logic [ 4:0] stage_table_q;
  logic        stage_bank_q;
  logic [ 7:0] stage_mask_q;
  logic [15:0] stage_first_q;
  logic [15:0] stage_count_q;
  logic [31:0] stage_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_kind_q  <= '0;
      stage_table_q <= '0;
      stage_bank_q  <= 1'b0;
      stage_mask_q  <= '0;
    end else if (reg_wr_valid && (reg_wr_addr == AddrDesc0)) begin
      stage_kind_q  <= reg_wr_data[1:0];
      stage_table_q <= reg_wr_data[12:8];
      stage_bank_q  <= reg_wr_data[16];
      stage_mask_q  <= reg_wr_data[31:24];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_first_q <= '0;
      stage_count_q <= '0;
    end else if (reg_wr_valid && (reg_wr_addr == AddrDesc1)) begin
      stage_first_q <= reg_wr_data[15:0];
      stage_count_q <= reg_wr_data[31:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_addr_q <= '0;
    end else if (reg_wr_valid && (reg_wr_addr == AddrDesc2)) begin
      stage_addr_q <= reg_wr_data;
    end
  end

  assign desc0_value = {stage_mask_q, 7'd0, stage_bank_q, 3'd0, stage_table_q, 6'd0, stage_kind_q};
  assign desc1_value = {stage_count_q, stage_first_q};
  assign desc2_value = stage_addr_q;

  // DESCRIPTOR FIFO
  desc_t              fifo_mem_q   [DescDepth];
  logic  [  PtrW-1:0] fifo_wr_q;
  logic  [  PtrW-1:0] fifo_rd_q;
  logic  [CountW-1:0] fifo_count_q;
  logic  [      15:0] seq_q;
  logic               push_write;
  logic               push;
  logic               pop;
  desc_t              push_desc;

  assign push_write = reg_wr_valid && (reg_wr_addr == AddrDescPush);
  assign push = push_write && (fifo_count_q != CountW'(DescDepth));
  assign push_desc = '{
          kind: stage_kind_q,
          table_id: stage_table_q,
          bank: stage_bank_q,
          ctx_mask: stage_mask_q,
          first: stage_first_q,
          count: stage_count_q,
          addr: stage_addr_q,
          seq: seq_q
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_q <= '0;
      seq_q     <= '0;
    end else if (push) begin
      fifo_wr_q <= fifo_wr_q + 1'b1;
      seq_q     <= seq_q + 16'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_rd_q <= '0;
    end else if (pop) begin
      fifo_rd_q <= fifo_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
    end else if (push != pop) begin
      fifo_count_q <= push ? fifo_count_q + 1'b1 : fifo_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_mem_q[fifo_wr_q] <= push_desc;
    end
  end

  assign waiting = fifo_count_q;
  assign irq_desc_full = push_write && !push;

  // COMPLETION FIFO
  desc_done_t              done_mem_q   [DescDepth];
  logic       [  PtrW-1:0] done_wr_q;
  logic       [  PtrW-1:0] done_rd_q;
  logic       [CountW-1:0] done_count_q;
  logic                    done_push;
  logic                    done_take;
  desc_done_t              done_new;
  desc_done_t              done_head;

  assign done_take = done_pop && (done_count_q != '0);
  assign done_head = done_mem_q[done_rd_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wr_q <= '0;
    end else if (done_push) begin
      done_wr_q <= done_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_rd_q <= '0;
    end else if (done_take) begin
      done_rd_q <= done_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_count_q <= '0;
    end else if (done_push != done_take) begin
      done_count_q <= done_push ? done_count_q + 1'b1 : done_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) begin
      done_mem_q[done_wr_q] <= done_new;
    end
  end

  assign completions = done_count_q;
  assign done_value = (done_count_q != '0) ?
      {1'b1, 1'b0, done_head.status, 12'd0, done_head.seq} : 32'd0;

  // RUNNING DESCRIPTOR
  // A descriptor starts only with room for its completion, as only one runs at a time.
  dq_state_e           state_q;
  desc_t               run_q;
  logic                load_struct_q;
  logic                bank_failed_q     [2];
  desc_status_e        status_q;
  logic                check_refused;
  logic                check_table_known;
  logic         [16:0] check_end;

  assign pop = (state_q == StIdle) && (fifo_count_q != '0) && (done_count_q != CountW'(DescDepth));

  always_ff @(posedge clk) begin
    if (pop) begin
      run_q <= fifo_mem_q[fifo_rd_q];
    end
  end

  // CHECK
  assign check_table_known = (run_q.table_id <= TblHeat);
  assign check_end = 17'(run_q.first) + 17'(run_q.count);

  always_comb begin
    check_refused = !check_table_known || (run_q.count == '0) || (run_q.addr[3:0] != '0) ||
        (check_end > table_size(run_q.table_id));
    if ((run_q.table_id >= TblLeg) && tbl_dq_bank_in_use[run_q.bank]) begin
      check_refused = 1'b1;
    end
    if ((run_q.table_id < TblLeg) && !struct_grant) begin
      check_refused = 1'b1;
    end
  end

  logic is_load;
  logic is_swap;
  logic swap_refused;

  assign is_load = (run_q.kind == DescLoad);
  assign is_swap = (run_q.kind == DescSwap);
  assign swap_refused = bank_failed_q[run_q.bank];

  // DMA REQUEST
  logic     req_valid_q;
  dma_req_t req_q;
  logic     check_load;
  logic     dma_done;

  assign check_load = (state_q == StCheck) && is_load && !check_refused;
  assign dma_done   = (state_q == StLoad) && dma_dq_done_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (check_load || dq_dma_req_ready) begin
      req_valid_q <= check_load;
    end
  end

  always_ff @(posedge clk) begin
    if (check_load) begin
      req_q <= '{
          table_id: tbl_id_e'(run_q.table_id),
          bank: run_q.bank,
          first: run_q.first,
          entry_words: table_words(run_q.table_id),
          total_words: 24'(run_q.count) * 24'(table_words(run_q.table_id)),
          addr: run_q.addr
      };
    end
  end

  assign dq_dma_req_valid = req_valid_q;
  assign dq_dma_req = req_q;

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (pop) state_q <= StCheck;
        end
        StCheck: begin
          state_q <= check_load ? StRequest : StComplete;
        end
        StRequest: begin
          if (dq_dma_req_ready) state_q <= StLoad;
        end
        StLoad: begin
          if (dma_dq_done_valid) state_q <= StComplete;
        end
        StComplete: begin
          state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == StCheck) begin
      if (is_swap) begin
        status_q <= swap_refused ? DescStatusRefused : DescStatusDone;
      end else begin
        status_q <= DescStatusRefused;
      end
    end else if (dma_done) begin
      status_q <= dma_dq_done_error ? DescStatusError : DescStatusDone;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_struct_q <= 1'b0;
    end else if (check_load || dma_done) begin
      load_struct_q <= check_load && (run_q.table_id < TblLeg);
    end
  end

  // A banked load that ends in error marks its bank failed until a later load into it succeeds.
  for (genvar b = 0; b < 2; b++) begin : g_failed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_failed_q[b] <= 1'b0;
      end else if (dma_done && (run_q.table_id >= TblLeg) && (run_q.bank == 1'(b))) begin
        bank_failed_q[b] <= dma_dq_done_error;
      end
    end
  end : g_failed

  assign running = (state_q != StIdle);
  assign dq_tbl_load_active = (state_q == StRequest) || (state_q == StLoad);
  assign dq_tbl_struct_load = load_struct_q;

  // SWAP
  assign dq_tbl_swap_valid = (state_q == StCheck) && is_swap && !swap_refused;
  assign dq_tbl_swap_bank = run_q.bank;
  assign dq_tbl_swap_mask = MaxCtx'(run_q.ctx_mask[CtxMaskW-1:0]);

  // COMPLETION
  assign done_push = (state_q == StComplete);
  assign done_new = '{status: status_q, seq: run_q.seq};

  assign irq_desc_done = done_push;
  assign irq_table_refused = (state_q == StCheck) && (is_swap ? swap_refused : !check_load);
  assign irq_dma_error = dma_done && dma_dq_done_error;

endmodule
