// Reference model of the syndrome ingest, written from the interface specification.
package tb_ingest_pkg;

  typedef bit [511:0] round_vec_t;

  // Configuration of one context as the registers hold it.
  class CtxCfg;
    bit enable;
    int rounds;  // W
    int commit;  // C
    int dets;  // M
    longint budget;

    function int bpr();
      return (dets + 63) / 64;
    endfunction

    function round_vec_t mask();
      round_vec_t m = '0;
      for (int i = 0; i < dets; i++) m[i] = 1'b1;
      return m;
    endfunction
  endclass

  // One experiment: its detector vectors with every carry applied so far.
  class ExpModel;
    int tag;
    int rounds_w;
    int commit_c;
    int dets;
    round_vec_t det[$];
    int sched[$];
    longint arrive[$];  // cycle of the round's tlast
    longint arrive_budget[$];  // the context's budget at that tlast
    round_vec_t meas_prev;
    round_vec_t pending[int];  // carries for rounds not yet arrived
    bit final_seen;
    bit trunc;
    bit aborted;
    bit closed_out;  // last window formed
    int next_start;
    int windows;

    function bit ended();
      return final_seen || trunc || aborted;
    endfunction
  endclass

  // One formed window, expected as a job.
  class WinModel;
    ExpModel e;
    int      ctx;
    int      seq;
    int      start;
    int      rounds;
    int      commit;
    bit      exp_first;
    bit      exp_last;
    bit      truncated;
    bit      may_abort;  // formed before a host abort
    longint  abort_at = -1;  // cycle of the first abort pulse after its formation
  endclass

  class CtxModel;
    bit      open;
    int      expected;
    int      tag;
    int      last_error;
    int      seq;
    ExpModel cur;
    WinModel wins       [$];
    bit      abort_seen;
  endclass

  class IngestModel;
    int      num_ctx;
    CtxCfg   cfg       [];
    CtxModel ctx       [];
    int      bad_count;

    // packet in progress
    typedef enum {
      PkIdle,
      PkPayload,
      PkDrop
    } pk_state_e;
    pk_state_e  pk_state;
    int         pk_ctx;
    bit         pk_new;
    bit         pk_final;
    int         pk_round;
    int         pk_sched;
    int         pk_beat;
    round_vec_t pk_meas;
    bit         pk_aborted;  // the context was aborted while this round was received

    function new(int n);
      num_ctx = n;
      cfg = new[n];
      ctx = new[n];
      foreach (cfg[c]) cfg[c] = new();
      reset();
    endfunction

    function void reset();
      foreach (ctx[c]) ctx[c] = new();
      bad_count = 0;
      pk_state  = PkIdle;
    endfunction

    // WINDOW FORMATION
    function void form(int c);
      CtxModel cm = ctx[c];
      ExpModel e = cm.cur;
      if (e == null) return;
      while (!e.closed_out) begin
        int s = e.next_start;
        int present = e.det.size() - s;
        WinModel w;
        if ((present > e.rounds_w) || ((present == e.rounds_w) && !e.final_seen)) begin
          w = new();
          w.rounds = e.rounds_w;
          w.commit = e.commit_c;
          w.exp_last = 0;
          w.truncated = 0;
        end else if ((e.final_seen || e.trunc) && (present >= 1)) begin
          w = new();
          w.rounds = present;
          w.commit = present;
          w.exp_last = 1;
          w.truncated = e.trunc;
          e.closed_out = 1;
        end else begin
          break;
        end
        w.e = e;
        w.ctx = c;
        w.start = s;
        w.seq = cm.seq;
        w.exp_first = (e.windows == 0);
        cm.seq = (cm.seq + 1) % 65536;
        e.windows++;
        e.next_start = s + w.commit;
        cm.wins.push_back(w);
      end
    endfunction

    function void truncate(int c);
      CtxModel cm = ctx[c];
      cm.open = 0;
      cm.expected = 0;
      if (cm.cur != null && !cm.cur.ended()) begin
        cm.cur.trunc = 1;
        cm.cur.pending.delete();
        form(c);
      end
    endfunction

    function void bad(int c, int code, bit trunc_it);
      if ($test$plusargs("debug"))
        $display(
            "model: bad ctx %0d code %0d trunc %0d state %s", c, code, trunc_it, pk_state.name()
        );
      bad_count++;
      if (c < num_ctx) ctx[c].last_error = code;
      if (trunc_it) truncate(c);
    endfunction

    function void commit_round(longint cycle);
      CtxModel cm = ctx[pk_ctx];
      CtxCfg k = cfg[pk_ctx];
      round_vec_t meas = pk_meas & k.mask();
      round_vec_t d;
      ExpModel e;
      if (pk_new) begin
        e = new();
        e.tag = (cm.tag + 1) % 16;
        e.rounds_w = k.rounds;
        e.commit_c = k.commit;
        e.dets = k.dets;
        e.meas_prev = '0;
        cm.tag = e.tag;
        cm.cur = e;
      end
      e = cm.cur;
      d = meas ^ e.meas_prev;
      if (e.pending.exists(pk_round)) begin
        d ^= e.pending[pk_round];
        e.pending.delete(pk_round);
      end
      e.det.push_back(d & k.mask());
      e.sched.push_back(pk_sched);
      e.arrive.push_back(cycle);
      e.arrive_budget.push_back(k.budget);
      e.meas_prev = meas;
      cm.open = !pk_final;
      cm.expected = pk_final ? 0 : (pk_round + 1) % 65536;
      if (pk_final) begin
        e.final_seen = 1;
        e.pending.delete();
      end
      form(pk_ctx);
    endfunction

    // One accepted beat of the stream, in order.
    function void beat(bit [63:0] data, bit last, longint cycle);
      unique case (pk_state)
        PkIdle: begin
          int c = int'(data[2:0]);
          bit first = data[3];
          bit fin = data[4];
          int sched = int'(data[15:8]);
          int round = int'(data[31:16]);
          int code = 0;
          bit trunc_it = 0;
          bit is_new = 0;
          if (c >= num_ctx || !cfg[c].enable) begin
            code = 1;
          end else if (!ctx[c].open) begin
            if (first && round == 0) is_new = 1;
            else code = 2;
          end else if (first) begin
            code = 4;
            trunc_it = 1;
          end else if (round != ctx[c].expected) begin
            code = 2;
            trunc_it = 1;
          end
          if (code != 0) begin
            bad(c, code, trunc_it);
            pk_state = last ? PkIdle : PkDrop;
          end else if (last) begin
            bad(c, 3, !is_new);
            pk_state = PkIdle;
          end else begin
            pk_ctx = c;
            pk_new = is_new;
            pk_final = fin;
            pk_round = round;
            pk_sched = sched;
            pk_beat = 0;
            pk_meas = '0;
            pk_aborted = 0;
            pk_state = PkPayload;
          end
        end
        PkPayload: begin
          int n = cfg[pk_ctx].bpr();
          pk_meas[64*pk_beat+:64] = data;
          if (pk_beat == n - 1) begin
            if (last) begin
              if (!pk_aborted) commit_round(cycle);
              pk_state = PkIdle;
            end else begin
              bad(pk_ctx, 3, !pk_new && !pk_aborted);
              pk_state = PkDrop;
            end
          end else if (last) begin
            bad(pk_ctx, 3, !pk_new && !pk_aborted);
            pk_state = PkIdle;
          end else begin
            pk_beat++;
          end
        end
        PkDrop: begin
          if (last) pk_state = PkIdle;
        end
        default: pk_state = PkIdle;
      endcase
    endfunction

    // Host abort. A round of the context still being received is dropped at
    // its tlast, and a wrong length is counted but truncates nothing.
    function void abort(int c);
      CtxModel cm = ctx[c];
      if (pk_state == PkPayload && pk_ctx == c) pk_aborted = 1;
      cm.open = 0;
      cm.expected = 0;
      foreach (cm.wins[i]) cm.wins[i].may_abort = 1;
      if (cm.cur != null && !cm.cur.closed_out) begin
        cm.cur.aborted = 1;
        cm.cur.closed_out = 1;
        cm.cur.pending.delete();
      end
    endfunction

    // A carry beat sent for window w.
    function void carry(WinModel w, int target, int beat_idx, bit [63:0] bits);
      ExpModel e = w.e;
      int r = w.start + w.commit + target;
      round_vec_t v = '0;
      v[64*beat_idx+:64] = bits;
      if (r < e.det.size()) begin
        e.det[r] ^= v;
      end else if (!e.ended()) begin
        if (e.pending.exists(r)) e.pending[r] ^= v;
        else e.pending[r] = v;
      end
    endfunction

    // Detector beat i of window w as the loader should read it.
    function bit [63:0] window_beat(WinModel w, int i);
      int n = (w.e.dets + 63) / 64;
      round_vec_t v = w.e.det[w.start+i/n];
      return v[64*(i%n)+:64];
    endfunction

    function bit [63:0] window_mask(WinModel w, int i);
      int n = (w.e.dets + 63) / 64;
      bit [63:0] m = '0;
      for (int b = 0; b < 64; b++) m[b] = (64 * (i % n) + b) < w.e.dets;
      return m;
    endfunction
  endclass

  // Round packets queued for the stream driver.
  class PacketQueue;
    bit [64:0] q[$];  // {last, data}

    function bit [63:0] header(int c, bit first, bit fin, int sched, int round);
      bit [63:0] h = '0;
      h[2:0] = 3'(c);
      h[3] = first;
      h[4] = fin;
      h[7:5] = 3'($urandom_range(7));  // reserved bits are ignored
      h[15:8] = 8'(sched);
      h[31:16] = 16'(round);
      h[63:32] = $urandom();
      return h;
    endfunction

    // kind: 0 clean, 1 early tlast, 2 missing tlast, 3 header only
    function void round(int c, int n, int round_no, bit first, bit fin, int kind = 0);
      int sched = $urandom_range(255);
      if (n < 1) n = 1;
      if (kind == 3) begin
        q.push_back({1'b1, header(c, first, fin, sched, round_no)});
        return;
      end
      q.push_back({1'b0, header(c, first, fin, sched, round_no)});
      if (kind == 1 && n == 1) begin
        // no payload beat can end early: send the header alone
        q[$][64] = 1'b1;
        return;
      end
      for (int i = 0; i < n; i++) begin
        bit last = (i == n - 1);
        bit [63:0] d = {$urandom(), $urandom()};
        if (kind == 1) begin
          if (i == n - 2) begin
            q.push_back({1'b1, d});
            return;
          end
          last = 1'b0;
        end
        if (kind == 2) last = 1'b0;
        q.push_back({last, d});
      end
      if (kind == 2) q.push_back({1'b1, {$urandom(), $urandom()}});
    endfunction
  endclass

endpackage
