// Benes network test against a looping-algorithm router built from the topology rules.
module tb_benes;
  import lbv_pkg::*;

  localparam int unsigned Width = 12;
  localparam int unsigned RandomPerms = 1000;
  localparam int unsigned Watchdog = 20000;

  typedef logic [NumBanks-1:0][Width-1:0] port_vec_t;
  typedef int unsigned perm_t[NumBanks];

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUTS
  logic                      in_valid;
  logic      [BenesBits-1:0] in_ctl;
  port_vec_t                 fwd_in;
  port_vec_t                 rev_in;
  port_vec_t                 fwd_out;
  port_vec_t                 rev_out;

  lbv_benes #(
      .Width  (Width),
      .Reverse(1'b0)
  ) u_forward (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_benes_valid(in_valid),
      .src_benes_ctl  (in_ctl),
      .src_benes_data (fwd_in),
      .benes_dst_data (fwd_out)
  );

  lbv_benes #(
      .Width  (Width),
      .Reverse(1'b1)
  ) u_reverse (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_benes_valid(in_valid),
      .src_benes_ctl  (in_ctl),
      .src_benes_data (rev_in),
      .benes_dst_data (rev_out)
  );

  // ROUTER
  // Looping algorithm, one recursion depth at a time. Sub-network u of depth d
  // holds its local destinations in level[u*n +: n] with n = 128 >> d.
  function automatic logic [BenesBits-1:0] route(input perm_t dest);
    logic [BenesBits-1:0] ctl;
    int level[NumBanks];
    int next_level[NumBanks];
    int side[NumBanks];
    int source[NumBanks];
    int n;
    int half;
    int node;
    int partner;
    int upper_count;
    int lower_count;
    ctl = '0;
    for (int i = 0; i < NumBanks; i++) level[i] = dest[i];
    for (int depth = 0; depth < BankW; depth++) begin
      n = NumBanks >> depth;
      half = n / 2;
      for (int u = 0; u < (1 << depth); u++) begin
        if (n == 2) begin
          ctl[(BankW-1)*BenesSwitches+u] = (level[u*2] == 1);
          continue;
        end
        for (int i = 0; i < n; i++) begin
          side[i] = -1;
          source[level[u*n+i]] = i;
        end
        for (int start = 0; start < n; start += 2) begin
          node = start;
          while (side[node] == -1) begin
            side[node] = 0;
            partner = source[level[u*n+node]^1];
            side[partner] = 1;
            node = partner ^ 1;
          end
        end
        for (int i = 0; i < half; i++) begin
          ctl[depth*BenesSwitches+u*half+i] = (side[2*i] == 1);
          ctl[(BenesStages-1-depth)*BenesSwitches+u*half+i] = (side[source[2*i]] == 1);
        end
        upper_count = 0;
        lower_count = 0;
        for (int i = 0; i < n; i++) begin
          if (side[i] == 0) next_level[u*n+i/2] = level[u*n+i] / 2;
          else next_level[u*n+half+i/2] = level[u*n+i] / 2;
          if (side[i] == 0) upper_count++;
          else lower_count++;
        end
        if (upper_count != half || lower_count != half) $fatal(1, "router split is unbalanced");
      end
      if (n > 2) level = next_level;
    end
    return ctl;
  endfunction

  // STIMULUS AND CHECK
  typedef struct {
    perm_t     dest;
    port_vec_t fwd_in;
    port_vec_t rev_in;
  } job_t;

  job_t pending[$];
  job_t flight[3];
  logic flight_valid[3];
  int unsigned checked;
  int unsigned errors;
  int unsigned cycle;

  function automatic perm_t random_perm();
    perm_t p;
    int unsigned j;
    int unsigned t;
    for (int i = 0; i < NumBanks; i++) p[i] = i;
    for (int i = NumBanks - 1; i > 0; i--) begin
      j = $urandom_range(i, 0);
      t = p[i];
      p[i] = p[j];
      p[j] = t;
    end
    return p;
  endfunction

  function automatic job_t make_job(input perm_t dest);
    job_t job;
    job.dest = dest;
    for (int i = 0; i < NumBanks; i++) begin
      job.fwd_in[i] = {5'($urandom), 7'(i)};
      job.rev_in[i] = {5'($urandom), 7'(i)};
    end
    return job;
  endfunction

  task automatic check_job(input job_t job);
    for (int b = 0; b < NumBanks; b++) begin
      if (fwd_out[job.dest[b]] !== job.fwd_in[b]) begin
        errors++;
        if (errors < 10)
          $error(
              "forward: bank %0d should reach lane %0d, lane holds %h expected %h",
              b,
              job.dest[b],
              fwd_out[job.dest[b]],
              job.fwd_in[b]
          );
      end
      if (rev_out[b] !== job.rev_in[job.dest[b]]) begin
        errors++;
        if (errors < 10)
          $error(
              "reverse: lane %0d should reach bank %0d, bank holds %h expected %h",
              job.dest[b],
              b,
              rev_out[b],
              job.rev_in[job.dest[b]]
          );
      end
    end
    checked++;
  endtask

  initial begin
    perm_t p;
    job_t  job;
    void'($urandom(32'h5eed_0b35));

    // identity, reversal, two rotations, then random permutations
    for (int i = 0; i < NumBanks; i++) p[i] = i;
    pending.push_back(make_job(p));
    for (int i = 0; i < NumBanks; i++) p[i] = NumBanks - 1 - i;
    pending.push_back(make_job(p));
    for (int i = 0; i < NumBanks; i++) p[i] = (i + 1) % NumBanks;
    pending.push_back(make_job(p));
    for (int i = 0; i < NumBanks; i++) p[i] = (i + NumBanks / 2) % NumBanks;
    pending.push_back(make_job(p));
    for (int k = 0; k < RandomPerms; k++) pending.push_back(make_job(random_perm()));

    in_valid = 1'b0;
    in_ctl   = '0;
    fwd_in   = '0;
    rev_in   = '0;
    for (int s = 0; s < 3; s++) flight_valid[s] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // One job per cycle with random bubbles, so that the control delays must
    // follow the data through stalls of the valid stream.
    while (pending.size() > 0 || flight_valid[0] || flight_valid[1] || flight_valid[2]) begin
      logic send;
      send = (pending.size() > 0) && ($urandom_range(3, 0) != 0);
      if (send) begin
        job = pending.pop_front();
        in_valid <= 1'b1;
        in_ctl   <= route(job.dest);
        fwd_in   <= job.fwd_in;
        rev_in   <= job.rev_in;
      end else begin
        in_valid <= 1'b0;
        in_ctl   <= {BenesBits{1'($urandom)}};
        fwd_in   <= '1;
        rev_in   <= '1;
      end
      @(posedge clk);
      #1;
      flight[2] = flight[1];
      flight_valid[2] = flight_valid[1];
      flight[1] = flight[0];
      flight_valid[1] = flight_valid[0];
      flight[0] = job;
      flight_valid[0] = send;
      if (flight_valid[2]) check_job(flight[2]);
    end

    if (checked != RandomPerms + 4) $error("checked %0d permutations", checked);
    if (errors != 0 || checked != RandomPerms + 4) $fatal(1, "FAIL tb_benes: %0d errors", errors);
    $display("PASS tb_benes (%0d permutations, both directions)", checked);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "FAIL tb_benes: watchdog");
  end

  initial cycle = 0;

endmodule
