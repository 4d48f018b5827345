// Solution store test: random writes, swaps and reads against a model of the buffer roles.
module tb_sol_store;
  import lbv_pkg::*;

  // A power of two, so that the word after the last wraps onto word 0 in the RAM address and
  // only the range check keeps a write beyond the build out of the buffers.
  localparam int unsigned SlotWords = 32;
  localparam int unsigned Cycles = 20000;

  typedef logic [NumBanks-1:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic              wr_en;
  logic              wr_spare;
  logic  [      1:0] wr_buf;
  logic  [WordW-1:0] wr_word;
  word_t             wr_bits;
  logic              swap_valid;
  logic  [      1:0] swap_buf;
  logic              rd_en;
  logic  [      1:0] rd_buf;
  logic  [WordW-1:0] rd_word;
  word_t             rd_bits;

  lbv_sol_store #(
      .SlotWords(SlotWords),
      .HasRelay (1'b1)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_sol_wr_en     (wr_en),
      .eng_sol_wr_spare  (wr_spare),
      .eng_sol_wr_buf    (wr_buf),
      .eng_sol_wr_word   (wr_word),
      .eng_sol_wr_bits   (wr_bits),
      .eng_sol_swap_valid(swap_valid),
      .eng_sol_swap_buf  (swap_buf),
      .cmt_sol_rd_en     (rd_en),
      .cmt_sol_rd_buf    (rd_buf),
      .cmt_sol_rd_word   (rd_word),
      .sol_cmt_rd_bits   (rd_bits)
  );

  // MODEL
  // Each window buffer and the spare by role. A swap exchanges a window buffer with the spare.
  word_t model_buf  [4][SlotWords];
  word_t model_spare[   SlotWords];
  bit    known_buf  [4][SlotWords];
  bit    known_spare[   SlotWords];
  int    checks = 0;
  int    errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  task automatic idle();
    wr_en      = 1'b0;
    wr_spare   = 1'b0;
    wr_buf     = '0;
    wr_word    = '0;
    wr_bits    = '0;
    swap_valid = 1'b0;
    swap_buf   = '0;
    rd_en      = 1'b0;
    rd_buf     = '0;
    rd_word    = '0;
  endtask

  // One cycle: an optional write, swap and read, the read checked a cycle later.
  task automatic step(input bit do_write, input bit spare, input int write_buf,
                      input int write_word, input word_t bits, input bit do_swap, input int swapped,
                      input bit do_read, input int read_buf, input int read_word);
    word_t expected;
    bit    check_read;
    idle();
    wr_en      = do_write;
    wr_spare   = spare;
    wr_buf     = 2'(write_buf);
    wr_word    = WordW'(write_word);
    wr_bits    = bits;
    swap_valid = do_swap;
    swap_buf   = 2'(swapped);
    rd_en      = do_read;
    rd_buf     = 2'(read_buf);
    rd_word    = WordW'(read_word);
    check_read = 1'b0;
    if (do_read) begin
      if (read_word >= SlotWords) begin
        expected   = '0;
        check_read = 1'b1;
      end else if (known_buf[read_buf][read_word]) begin
        expected   = model_buf[read_buf][read_word];
        check_read = 1'b1;
      end
    end
    @(posedge clk);
    #1;
    if (do_write && write_word < SlotWords) begin
      if (spare) begin
        model_spare[write_word] = bits;
        known_spare[write_word] = 1'b1;
      end else begin
        model_buf[write_buf][write_word] = bits;
        known_buf[write_buf][write_word] = 1'b1;
      end
    end
    if (do_swap) begin
      for (int w = 0; w < SlotWords; w++) begin
        word_t held;
        bit    held_known;
        held = model_buf[swapped][w];
        held_known = known_buf[swapped][w];
        model_buf[swapped][w] = model_spare[w];
        known_buf[swapped][w] = known_spare[w];
        model_spare[w] = held;
        known_spare[w] = held_known;
      end
    end
    idle();
    if (check_read) begin
      checks++;
      if (rd_bits !== expected) begin
        fail($sformatf(
             "buffer %0d word %0d reads %h, expected %h", read_buf, read_word, rd_bits, expected));
      end
    end
  endtask

  function automatic word_t random_word();
    word_t bits;
    for (int k = 0; k < NumBanks / 32; k++) bits[32*k+:32] = $urandom;
    return bits;
  endfunction

  initial begin
    idle();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1;

    // Every word of every buffer and the spare written, then read back
    for (int b = 0; b < 4; b++) begin
      for (int w = 0; w < SlotWords; w++) step(1, 0, b, w, random_word(), 0, 0, 0, 0, 0);
    end
    for (int w = 0; w < SlotWords; w++) step(1, 1, 0, w, random_word(), 0, 0, 0, 0, 0);
    for (int b = 0; b < 4; b++) begin
      for (int w = 0; w < SlotWords; w++) step(0, 0, 0, 0, '0, 0, 0, 1, b, w);
    end

    // Writes, swaps and reads at random, never reading the buffer being written or swapped
    for (int n = 0; n < Cycles; n++) begin
      int write_buf;
      int read_buf;
      int swapped;
      bit do_write;
      bit spare;
      bit do_swap;
      bit do_read;
      do_write  = ($urandom_range(3) != 0);
      spare     = ($urandom_range(3) == 0);
      write_buf = $urandom_range(3);
      read_buf  = $urandom_range(3);
      swapped   = $urandom_range(3);
      do_swap   = ($urandom_range(15) == 0);
      do_read   = ($urandom_range(1) == 0);
      if (do_read && do_write && !spare && (read_buf == write_buf)) do_write = 1'b0;
      if (do_read && do_swap && (swapped == read_buf)) do_swap = 1'b0;
      step(do_write, spare, write_buf, $urandom_range(SlotWords - 1), random_word(), do_swap,
           swapped, do_read, read_buf, $urandom_range(SlotWords - 1));
    end

    // A word beyond the build is neither written nor read. The range assertions are turned off
    // for these accesses, which no engine or commit unit makes.
    $assertoff;
    for (int b = 0; b < 4; b++) begin
      step(1, 0, b, SlotWords, random_word(), 0, 0, 0, 0, 0);
      step(1, 0, b, SlotWords + 1, random_word(), 0, 0, 0, 0, 0);
    end
    step(1, 1, 0, SlotWords, random_word(), 0, 0, 0, 0, 0);
    for (int b = 0; b < 4; b++) step(0, 0, 0, 0, '0, 0, 0, 1, b, SlotWords);
    $asserton;
    step(0, 0, 0, 0, '0, 1, 2, 0, 0, 0);
    for (int b = 0; b < 4; b++) begin
      for (int w = 0; w < 2; w++) step(0, 0, 0, 0, '0, 0, 0, 1, b, w);
    end

    if (errors != 0) begin
      $display("FAIL tb_sol_store: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $display("%0d checks", checks);
    $display("PASS tb_sol_store");
    $finish;
  end

endmodule
