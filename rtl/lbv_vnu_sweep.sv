// Window sweep: exports the old window's hard decisions and loads the new window's priors.
module lbv_vnu_sweep
  import lbv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      eng_vnu_sweep_start,
    input  logic       [     WordW:0] eng_vnu_export_words,
    input  logic                      eng_vnu_export_zero,
    input  logic       [         1:0] eng_vnu_export_sol,
    input  logic       [     WordW:0] eng_vnu_load_words,
    input  logic                      eng_vnu_load_half,
    output logic                      vnu_eng_sweep_done,
    output logic                      sweep_active,
    // prior reads
    output logic                      vnu_pg_rd_en,
    output logic                      vnu_pg_rd_half,
    output logic       [   WordW-1:0] vnu_pg_rd_word,
    input  llr_t       [NumBanks-1:0] pg_vnu_rd_prior,
    // solution store
    output logic                      vnu_sol_wr_en,
    output logic       [         1:0] vnu_sol_wr_buf,
    output logic       [   WordW-1:0] vnu_sol_wr_word,
    output logic       [NumBanks-1:0] vnu_sol_wr_bits,
    // posterior and memory banks
    output logic                      sweep_rd_en,
    output logic       [   WordW-1:0] sweep_rd_word,
    input  post_word_t [NumBanks-1:0] pm_vnu_rd_data,
    output logic                      sweep_wr_en,
    output logic       [   WordW-1:0] sweep_wr_word,
    output post_word_t [NumBanks-1:0] sweep_wr_data
);

  // SEQUENCER
  // One word per cycle over the longer of the two ranges. A sweep with nothing
  // to move still sends one empty beat so that done follows every start.
  logic [WordW:0] count;
  logic [WordW:0] word;
  logic [WordW:0] export_words;
  logic [WordW:0] load_words;
  logic           export_zero;
  logic [    1:0] export_sol;
  logic           load_half;
  logic           issue;
  logic           issue_last;

  assign issue = sweep_active;
  assign issue_last = issue && (word + 1'b1 >= count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active <= 1'b0;
      word         <= '0;
      count        <= '0;
      export_words <= '0;
      load_words   <= '0;
      export_zero  <= 1'b0;
      export_sol   <= '0;
      load_half    <= 1'b0;
    end else if (eng_vnu_sweep_start) begin
      sweep_active <= 1'b1;
      word <= '0;
      count        <= (eng_vnu_export_words > eng_vnu_load_words) ?
          eng_vnu_export_words : eng_vnu_load_words;
      export_words <= eng_vnu_export_words;
      load_words <= eng_vnu_load_words;
      export_zero <= eng_vnu_export_zero;
      export_sol <= eng_vnu_export_sol;
      load_half <= eng_vnu_load_half;
    end else if (issue) begin
      word <= word + 1'b1;
      if (issue_last) sweep_active <= 1'b0;
    end
  end

  // READ STAGE
  logic do_export;
  logic do_load;

  assign do_export = issue && (word < export_words);
  assign do_load = issue && (word < load_words);

  assign sweep_rd_en = do_export && !export_zero;
  assign sweep_rd_word = word[WordW-1:0];
  assign vnu_pg_rd_en = do_load;
  assign vnu_pg_rd_half = load_half;
  assign vnu_pg_rd_word = word[WordW-1:0];

  // DATA STAGE
  logic             valid_s1;
  logic             last_s1;
  logic             export_s1;
  logic             zero_s1;
  logic             load_s1;
  logic [WordW-1:0] word_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      last_s1   <= 1'b0;
      export_s1 <= 1'b0;
      zero_s1   <= 1'b0;
      load_s1   <= 1'b0;
    end else begin
      valid_s1  <= issue;
      last_s1   <= issue_last;
      export_s1 <= do_export;
      zero_s1   <= export_zero;
      load_s1   <= do_load;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) word_s1 <= word[WordW-1:0];
  end

  // WRITE STAGE
  // The old word is read two cycles before the new one is written, so the bank
  // forwarding path never hands the prior back as the exported value.
  logic                valid_s2;
  logic                last_s2;
  logic                export_s2;
  logic                load_s2;
  logic [   WordW-1:0] word_s2;
  logic [NumBanks-1:0] signs_s2;
  llr_t [NumBanks-1:0] prior_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2  <= 1'b0;
      last_s2   <= 1'b0;
      export_s2 <= 1'b0;
      load_s2   <= 1'b0;
    end else begin
      valid_s2  <= valid_s1;
      last_s2   <= last_s1;
      export_s2 <= export_s1;
      load_s2   <= load_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) word_s2 <= word_s1;
    if (export_s1) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        signs_s2[b] <= !zero_s1 && pm_vnu_rd_data[b].post[PostW-1];
      end
    end
    if (load_s1) prior_s2 <= pg_vnu_rd_prior;
  end

  assign sweep_wr_en   = load_s2;
  assign sweep_wr_word = word_s2;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      sweep_wr_data[b].post = {{(PostW - LlrW) {prior_s2[b][LlrW-1]}}, prior_s2[b]};
      sweep_wr_data[b].tag  = 1'b0;
    end
  end

  assign vnu_sol_wr_en = export_s2;
  assign vnu_sol_wr_buf = export_sol;
  assign vnu_sol_wr_word = word_s2;
  assign vnu_sol_wr_bits = signs_s2;

  assign vnu_eng_sweep_done = valid_s2 && last_s2;

endmodule
