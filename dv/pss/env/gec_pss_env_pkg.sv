// lint cannot follow class members or narrow uses of int arguments,
// and the package holds classes named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package gec_pss_env_pkg;
  import gec_pss_pkg::*;

  // figures of the interface specification, kept apart from the design package
  localparam int RESULT_LATENCY = 10;
  localparam int LATENCY_TARGET = 12;
  localparam int SCAN_LIMIT = 16384;
  localparam int TIMEOUT_LIMIT = 128;
  localparam int COMMIT_BOUND = 140;
  localparam int EVENT_LAG = 12;
  localparam int QUEUE_ENTRIES = 1024;
  localparam int QUEUE_HEAD_MAX = 64;
  localparam int BEAT_SLOTS = 4;
  localparam int SIG_COUNT = 32;
  localparam int ERR_PRINT_MAX = 30;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_STAT = 12'h100;
  localparam logic [11:0] REG_SIG_COUNT = 12'h200;
  localparam logic [11:0] REG_SIG = 12'h800;

  localparam logic [31:0] ID_EXPECTED = 32'h5053_5331;
  localparam logic [31:0] VERSION_EXPECTED = 32'h0001_0000;

  localparam int STATS = 6;
  localparam int ST_FRAMES = 0;
  localparam int ST_MATCHED = 1;
  localparam int ST_LOST = 2;
  localparam int ST_BUS_ERR = 3;
  localparam int ST_DISCARD = 4;
  localparam int ST_MAC_ERR = 5;

  localparam int IRQS = 5;
  localparam int IQ_COMMIT_DONE = 0;
  localparam int IQ_REFUSED = 1;
  localparam int IQ_LOST = 2;
  localparam int IQ_BUS_ERR = 3;
  localparam int IQ_DISCARD = 4;

  // closing causes
  typedef enum int {
    CLOSE_EOP,
    CLOSE_BUS_ERR,
    CLOSE_OVERSIZE,
    CLOSE_TIMEOUT
  } close_e;

  // every port in one cycle
  typedef struct packed {
    logic                             rst_n;
    logic [SEG_NUM-1:0]               seg_valid;
    logic [SEG_NUM-1:0][SEG_W-1:0]    seg_data;
    logic [SEG_NUM-1:0]               seg_sop;
    logic [SEG_NUM-1:0]               seg_eop;
    logic [SEG_NUM-1:0][EMPTY_W-1:0]  seg_empty;
    logic [SEG_NUM-1:0]               seg_err;
    logic [SEG_NUM-1:0][HANDLE_W-1:0] seg_handle;
    logic                             tvalid;
    logic                             tready;
    logic [AXIS_DATA_W-1:0]           tdata;
    logic [AXIS_KEEP_W-1:0]           tkeep;
    logic                             tlast;
    logic                             awvalid;
    logic                             awready;
    logic [AXIL_ADDR_W-1:0]           awaddr;
    logic                             wvalid;
    logic                             wready;
    logic [AXIL_DATA_W-1:0]           wdata;
    logic [AXIL_DATA_W/8-1:0]         wstrb;
    logic                             bvalid;
    logic                             bready;
    logic [1:0]                       bresp;
    logic                             arvalid;
    logic                             arready;
    logic [AXIL_ADDR_W-1:0]           araddr;
    logic                             rvalid;
    logic                             rready;
    logic [AXIL_DATA_W-1:0]           rdata;
    logic [1:0]                       rresp;
    logic                             irq;
  } port_t;

  function automatic byte unsigned fold(byte unsigned b, bit nocase);
    if (nocase && b >= 8'h41 && b <= 8'h5a) return b + 8'h20;
    return b;
  endfunction

  // register word layout of one signature
  function automatic logic [31:0] sig_word_mask(int word);
    if (word < WORD_CTRL) return 32'hffff_ffff;
    if (word == WORD_CTRL) return 32'h0000_0f03;
    if (word == WORD_WINDOW) return 32'h3fff_3fff;
    return 32'h0;
  endfunction

  // a span of cycles in which something happens once
  class pss_window;
    int lo;
    int hi;
    function new(int first, int last);
      lo = first;
      hi = last;
    endfunction
  endclass

  // one table bank as the host wrote it, and a byte index for the scan
  class pss_table;
    logic         [31:0] words    [SIG_COUNT] [SIG_WORDS];
    bit                  enable   [SIG_COUNT];
    bit                  nocase   [SIG_COUNT];
    int                  len      [SIG_COUNT];
    int                  win_start[SIG_COUNT];
    int                  win_end  [SIG_COUNT];
    byte unsigned        value    [SIG_COUNT] [SIG_BYTES];
    byte unsigned        mask     [SIG_COUNT] [SIG_BYTES];
    int                  anchor   [SIG_COUNT];
    int                  bucket   [      256] [        $];
    bit                  built;

    function new();
      foreach (words[i, w]) words[i][w] = '0;
    endfunction

    function pss_table copy();
      pss_table t = new();
      t.words = words;
      return t;
    endfunction

    function void write(int sig, int word, logic [31:0] data, logic [3:0] strb);
      logic [31:0] v = words[sig][word];
      for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
      words[sig][word] = v & sig_word_mask(word);
      built = 0;
    endfunction

    // decode the words and index every signature by its most selective used byte
    function void build(int sig_num);
      for (int v = 0; v < 256; v++) bucket[v].delete();
      for (int i = 0; i < SIG_COUNT; i++) begin
        int best = -1;
        int best_bits = 0;
        for (int s = 0; s < SIG_BYTES; s++) begin
          value[i][s] = words[i][WORD_VALUE+s/4][8*(s%4)+:8];
          mask[i][s]  = words[i][WORD_MASK+s/4][8*(s%4)+:8];
        end
        enable[i] = words[i][WORD_CTRL][0] && i < sig_num;
        nocase[i] = words[i][WORD_CTRL][1];
        len[i] = int'(words[i][WORD_CTRL][11:8]) + 1;
        win_start[i] = int'(words[i][WORD_WINDOW][13:0]);
        win_end[i] = int'(words[i][WORD_WINDOW][29:16]);
        anchor[i] = -1;
        if (!enable[i]) continue;
        for (int s = SIG_BYTES - len[i]; s < SIG_BYTES; s++) begin
          int bits = $countones(mask[i][s]);
          if (bits > best_bits) begin
            best = s;
            best_bits = bits;
          end
        end
        anchor[i] = best;
        if (best < 0) continue;
        for (int v = 0; v < 256; v++)
        if (((fold(8'(v), nocase[i]) ^ fold(value[i][best], nocase[i])) & mask[i][best]) == 0)
          bucket[v].push_back(i);
      end
      built = 1;
    endfunction

    // first-match search over the scanned bytes
    function void scan(const ref byte unsigned data[$], input int scanned, input int sig_num,
                       output logic [31:0] match, output bit found, output int first_sig,
                       output int first_end);
      bit done[SIG_COUNT];
      match = '0;
      found = 0;
      first_sig = 0;
      first_end = 0;
      if (!built) build(sig_num);

      // all-wild signatures match at the first start the window allows
      for (int i = 0; i < SIG_COUNT; i++) begin
        int q_lo;
        int q_hi;
        done[i] = !enable[i];
        if (!enable[i] || anchor[i] >= 0) continue;
        done[i] = 1;
        q_lo = win_start[i];
        q_hi = win_end[i] < scanned - len[i] ? win_end[i] : scanned - len[i];
        if (q_lo > q_hi) continue;
        match[i] = 1;
        if (!found || q_lo + len[i] - 1 < first_end ||
            (q_lo + len[i] - 1 == first_end && i < first_sig)) begin
          found = 1;
          first_end = q_lo + len[i] - 1;
          first_sig = i;
        end
      end

      for (int p = 0; p < scanned; p++) begin
        int n_cand = bucket[data[p]].size();
        for (int c = 0; c < n_cand; c++) begin
          int i = bucket[data[p]][c];
          int n;
          int q;
          bit ok;
          if (done[i]) continue;
          n = len[i];
          q = p - anchor[i] + SIG_BYTES - n;
          if (q < win_start[i] || q > win_end[i] || q < 0 || q + n > scanned) continue;
          ok = 1;
          for (int s = SIG_BYTES - n; s < SIG_BYTES && ok; s++) begin
            byte unsigned b = data[q+s-(SIG_BYTES-n)];
            if (((fold(b, nocase[i]) ^ fold(value[i][s], nocase[i])) & mask[i][s]) != 0) ok = 0;
          end
          if (!ok) continue;
          done[i]  = 1;
          match[i] = 1;
          if (!found || q + n - 1 < first_end || (q + n - 1 == first_end && i < first_sig)) begin
            found = 1;
            first_end = q + n - 1;
            first_sig = i;
          end
        end
      end
    endfunction
  endclass

  // a frame between its SOP and its closing cycle
  class pss_frame;
    int                          seq;
    logic         [HANDLE_W-1:0] handle;
    int                          sop_cyc;
    byte unsigned                data       [$];
    pss_table                    table_ref;
    int                          epoch;
    int                          generation;
    bit                          scan;
  endclass

  // one expected result
  class pss_exp;
    pss_result_t res;
    int          close_cyc;
    close_e      cause;
    int          index;
    int          batch_pos;
    int          pops_early;
    int          pops_late   = -1;
    bit          maybe_lost;
    int          ideal_cyc   = -1;
    bit          timed;
    int          shown_cyc   = -1;
  endclass

  // a 48-bit event counter whose events land somewhere in a span of cycles
  class pss_counter;
    longint settled;
    longint maybe;
    int     maybe_hi;
    int     ev_lo    [$];
    int     ev_hi    [$];
    longint latch_lo;
    longint latch_hi;

    function void reset();
      settled = 0;
      maybe   = 0;
      ev_lo.delete();
      ev_hi.delete();
      latch_lo = 0;
      latch_hi = 0;
    endfunction

    function void add(int lo, int hi, int now);
      if (hi < now - 1) settled++;
      else begin
        ev_lo.push_back(lo);
        ev_hi.push_back(hi);
      end
    endfunction

    // events are settled one cycle late, so that a clear never meets a settled event
    function void tick(int now);
      while (ev_hi.size() > 0 && ev_hi[0] < now - 1) begin
        settled++;
        void'(ev_lo.pop_front());
        void'(ev_hi.pop_front());
      end
    endfunction

    // a clear acting in cycle w keeps the events counted in w or later
    function void clear(int w);
      int keep_lo[$];
      int keep_hi[$];
      if (maybe_hi < w) maybe = 0;
      settled = 0;
      foreach (ev_lo[i]) begin
        if (ev_hi[i] < w) continue;
        if (ev_lo[i] < w) begin
          maybe++;
          if (ev_hi[i] > maybe_hi) maybe_hi = ev_hi[i];
        end else begin
          keep_lo.push_back(ev_lo[i]);
          keep_hi.push_back(ev_hi[i]);
        end
      end
      ev_lo = keep_lo;
      ev_hi = keep_hi;
    endfunction

    function void range(int r, output longint lo, output longint hi);
      lo = settled;
      hi = settled + maybe;
      foreach (ev_lo[i]) begin
        if (ev_hi[i] < r) lo++;
        if (ev_lo[i] <= r) hi++;
      end
    endfunction
  endclass

  // a sticky status bit whose events land somewhere in a span of cycles
  class pss_irq_bit;
    pss_window ev         [$];
    bit        sure;
    bit        maybe;
    int        cleared_at;

    function void reset(int now);
      ev.delete();
      sure = 0;
      maybe = 0;
      cleared_at = now;
    endfunction

    function void add(pss_window w);
      ev.push_back(w);
    endfunction

    function void tick(int now);
      pss_window keep[$];
      foreach (ev[i]) begin
        if (ev[i].hi < now - 1) begin
          if (ev[i].lo >= cleared_at) sure = 1;
          else maybe = 1;
        end else keep.push_back(ev[i]);
      end
      ev = keep;
    endfunction

    // an event in the cycle of the write of one leaves the bit set
    function void clear(int w);
      pss_window keep[$];
      sure = 0;
      maybe = 0;
      cleared_at = w;
      foreach (ev[i]) begin
        if (ev[i].hi < w) continue;
        if (ev[i].lo < w) maybe = 1;
        else keep.push_back(ev[i]);
      end
      ev = keep;
    endfunction

    // 1 set, 0 clear, -1 either
    function int value(int r);
      bit pending = 0;
      if (sure) return 1;
      foreach (ev[i]) begin
        if (ev[i].hi < r && ev[i].lo >= cleared_at) return 1;
        if (ev[i].lo <= r) pending = 1;
      end
      return (maybe || pending) ? -1 : 0;
    endfunction
  endclass

  // a commit between acceptance and completion, completion somewhere in [lo, hi]
  class pss_commit;
    int        acc;
    int        lo;
    int        hi;
    pss_frame  wait_frame;
    pss_window done_window;
  endclass

  // a host write or read as accepted on the ports
  class pss_access;
    bit               write;
    int               acc;
    logic      [11:0] addr;
    logic      [31:0] data;
    logic      [ 3:0] strb;
    // read expectation taken at acceptance
    bit               exact;
    logic      [31:0] expect_value;
    logic      [31:0] expect_mask;
    longint           expect_lo;
    longint           expect_hi;
    bit               is_count_low;
    bit               is_count_high;
    int               pending_check;
    pss_commit        commit_ref;
    int               irq_value     [IRQS];
  endclass

  class pss_model;
    int                        sig_num;
    int                        cyc;
    int                        errors;
    bit                        trace;
    bit                        in_reset;

    // table and control
    pss_table                  shadow;
    pss_table                  active;
    int                        epoch;
    int                        generation;
    bit                        scan_enable;
    logic       [    IRQS-1:0] irq_enable;
    pss_commit                 commit;
    int                        commits_done;
    int                        commit_bound_max;

    // ingress
    pss_frame                  open_frame;
    bit                        closed_open;
    int                        next_seq;
    int                        formed;
    int                        batch;
    int                        batch_max;
    int                        five_cycles;

    // results
    pss_exp                    exp_q              [        $];
    pss_exp                    late_q             [        $];
    pss_exp                    ideal_q            [        $];
    pss_exp                    ideal_beat         [        $];
    bit                        ideal_held;
    bit                        taint;
    int                        pops;
    int                        lost;
    int                        lost_maybe;
    port_t                     prev;
    bit                        prev_valid;
    longint                    results_seen;
    longint                    results_timed;
    int                        lat_min;
    int                        lat_max;
    int                        timed_lat_min;
    int                        timed_lat_max;
    longint                    slipped;
    int                        occupancy_kept_max;
    int                        occupancy_lost_min;
    logic       [HANDLE_W-1:0] done_handles       [        $];
    pss_exp                    done_results       [        $];
    bit                        log_results;

    // statistics and status
    pss_counter                stats              [    STATS];
    pss_counter                sig_counts         [SIG_COUNT];
    pss_irq_bit                irq_bits           [     IRQS];

    // host accesses
    pss_access                 wr_open            [        $];
    pss_access                 rd_open            [        $];
    int                        refused;
    int                        irq_hist           [        4];

    function new(int signatures);
      sig_num = signatures;
      foreach (stats[k]) stats[k] = new();
      foreach (sig_counts[i]) sig_counts[i] = new();
      foreach (irq_bits[b]) irq_bits[b] = new();
      reset_state();
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= ERR_PRINT_MAX) $display("[%0d] ERROR model: %s", cyc, msg);
    endfunction

    function void reset_state();
      shadow = new();
      active = new();
      epoch = 0;
      generation = 0;
      scan_enable = 0;
      irq_enable = '0;
      commit = null;
      open_frame = null;
      closed_open = 0;
      next_seq = 0;
      formed = 0;
      exp_q.delete();
      late_q.delete();
      ideal_q.delete();
      ideal_beat.delete();
      ideal_held = 0;
      taint = 0;
      pops = 0;
      lost = 0;
      lost_maybe = 0;
      prev_valid = 0;
      wr_open.delete();
      rd_open.delete();
      foreach (stats[k]) stats[k].reset();
      foreach (sig_counts[i]) sig_counts[i].reset();
      foreach (irq_bits[b]) irq_bits[b].reset(cyc);
      foreach (irq_hist[i]) irq_hist[i] = -1;
    endfunction

    function void clear_figures();
      results_seen = 0;
      results_timed = 0;
      lat_min = 1 << 30;
      lat_max = 0;
      timed_lat_min = 1 << 30;
      timed_lat_max = 0;
      slipped = 0;
      batch_max = 0;
      five_cycles = 0;
      occupancy_kept_max = 0;
      occupancy_lost_min = 1 << 30;
      commit_bound_max = 0;
    endfunction

    function bit commit_pending();
      return commit != null;
    endfunction

    function bit idle();
      return open_frame == null && exp_q.size() == 0 && commit == null;
    endfunction

    // once per cycle with every port of that cycle, outputs settled
    function void observe(port_t p);
      cyc++;
      if (!p.rst_n) begin
        check_reset_outputs(p);
        reset_state();
        in_reset = 1;
        return;
      end
      in_reset = 0;
      check_known(p);
      stream(p);
      write_responses(p);
      read_responses(p);
      commit_progress();
      ingress(p);
      accesses(p);
      foreach (stats[k]) stats[k].tick(cyc);
      foreach (sig_counts[i]) sig_counts[i].tick(cyc);
      foreach (irq_bits[b]) irq_bits[b].tick(cyc);
      check_irq(p);
      prev = p;
      prev_valid = 1;
    endfunction

    function void check_reset_outputs(port_t p);
      if (p.tvalid !== 1'b0) error("o_axis_tvalid not low in reset");
      if (p.awready !== 1'b0 || p.wready !== 1'b0 || p.arready !== 1'b0)
        error("AXI4-Lite ready not low in reset");
      if (p.bvalid !== 1'b0 || p.rvalid !== 1'b0) error("AXI4-Lite valid not low in reset");
      if (p.irq !== 1'b0) error("o_irq not low in reset");
    endfunction

    function void check_known(port_t p);
      if ($isunknown({p.tvalid, p.awready, p.wready, p.bvalid, p.arready, p.rvalid, p.irq}))
        error("control output unknown");
      if (p.tvalid === 1'b1 && $isunknown({p.tkeep, p.tlast})) error("TKEEP or TLAST unknown");
      if (p.bvalid === 1'b1 && $isunknown(p.bresp)) error("BRESP unknown");
      if (p.rvalid === 1'b1 && $isunknown({p.rresp, p.rdata})) error("read data unknown");
    endfunction

    // ingress and frame closing

    function void add_segment(pss_frame f, logic [SEG_W-1:0] data, int nb);
      for (int b = 0; b < nb; b++) f.data.push_back(data[8*b+:8]);
    endfunction

    function void ingress(port_t p);
      batch = 0;

      // time-out comes first in its cycle
      if (open_frame != null && cyc == open_frame.sop_cyc + TIMEOUT_LIMIT) begin
        close(open_frame, CLOSE_TIMEOUT, 0);
        closed_open = 1;
      end

      for (int k = 0; k < SEG_NUM; k++) begin
        int nb;
        if (!p.seg_valid[k]) continue;
        nb = p.seg_eop[k] ? SEG_BYTES - int'(p.seg_empty[k]) : SEG_BYTES;
        if (p.seg_sop[k]) begin
          pss_frame f;
          if (open_frame != null) begin
            close(open_frame, CLOSE_BUS_ERR, 0);
            bus_error();
          end else if (closed_open) bus_error();
          closed_open = 0;
          f = new();
          f.seq = next_seq;
          next_seq = (next_seq + 1) % 65536;
          f.handle = p.seg_handle[k];
          f.sop_cyc = cyc;
          f.table_ref = active;
          f.epoch = epoch;
          f.generation = generation;
          f.scan = scan_enable;
          open_frame = f;
          if (trace)
            $display("[%0d] model: sop seq %0d slot %0d handle %04h", cyc, f.seq, k, f.handle);
          add_segment(f, p.seg_data[k], nb);
          if (p.seg_eop[k]) close(f, CLOSE_EOP, p.seg_err[k]);
        end else if (open_frame != null) begin
          add_segment(open_frame, p.seg_data[k], nb);
          if (p.seg_eop[k]) close(open_frame, CLOSE_EOP, p.seg_err[k]);
          else if (open_frame.data.size() >= SCAN_LIMIT) begin
            close(open_frame, CLOSE_OVERSIZE, 0);
            closed_open = 1;
          end
        end else if (closed_open) begin
          if (p.seg_eop[k]) closed_open = 0;
        end else begin
          stats[ST_DISCARD].add(cyc, cyc + EVENT_LAG, cyc);
          irq_event(IQ_DISCARD, cyc, cyc + EVENT_LAG);
          if (trace) $display("[%0d] model: discard slot %0d", cyc, k);
        end
      end
      if (batch > batch_max) batch_max = batch;
      if (batch > BEAT_SLOTS) five_cycles++;
    endfunction

    function void bus_error();
      stats[ST_BUS_ERR].add(cyc, cyc + EVENT_LAG, cyc);
      irq_event(IQ_BUS_ERR, cyc, cyc + EVENT_LAG);
    endfunction

    function void irq_event(int b, int lo, int hi);
      pss_window w = new(lo, hi);
      irq_bits[b].add(w);
    endfunction

    function void close(pss_frame f, close_e cause, bit mac_err);
      pss_exp e = new();
      logic [31:0] match;
      bit found;
      int first_sig;
      int first_end;
      int scanned = f.data.size();

      if (f.scan) f.table_ref.scan(f.data, scanned, sig_num, match, found, first_sig, first_end);
      else begin
        match = '0;
        found = 0;
        first_sig = 0;
        first_end = 0;
      end
      e.res = '0;
      e.res.seq = SEQ_W'(f.seq);
      e.res.handle = f.handle;
      e.res.length = LEN_W'(scanned);
      e.res.found = found;
      e.res.match = match;
      e.res.first_sig = SIG_IDX_W'(first_sig);
      e.res.first_end = OFFSET_W'(first_end);
      e.res.epoch = EPOCH_W'(f.epoch);
      e.res.mac_err = cause == CLOSE_EOP && mac_err;
      e.res.bus_err = cause == CLOSE_BUS_ERR;
      e.res.oversize = cause == CLOSE_OVERSIZE;
      e.res.timeout = cause == CLOSE_TIMEOUT;
      e.res.scanned = f.scan;
      e.close_cyc = cyc;
      e.cause = cause;
      e.index = formed++;
      e.batch_pos = batch++;
      e.pops_early = pops;
      e.maybe_lost = e.index - lost - pops >= QUEUE_ENTRIES;
      if (e.maybe_lost) lost_maybe++;
      exp_q.push_back(e);
      late_q.push_back(e);
      if (trace)
        $display(
            "[%0d] model: close seq %0d cause %s length %0d match %08h epoch %0d",
            cyc,
            f.seq,
            cause.name(),
            scanned,
            match,
            f.epoch
        );

      stats[ST_FRAMES].add(cyc, cyc + EVENT_LAG, cyc);
      if (match != 0) stats[ST_MATCHED].add(cyc, cyc + EVENT_LAG, cyc);
      if (e.res.mac_err) stats[ST_MAC_ERR].add(cyc, cyc + EVENT_LAG, cyc);
      for (int i = 0; i < SIG_COUNT; i++)
      if (match[i]) sig_counts[i].add(cyc, cyc + EVENT_LAG, cyc);

      if (f == open_frame) open_frame = null;
      if (commit != null && commit.wait_frame == f) begin
        commit.wait_frame = null;
        if (cyc > commit.lo) commit.lo = cyc;
        narrowed();
      end
    endfunction

    // result stream

    function void stream(port_t p);
      int slots = 0;
      bit held;

      // results reach the ideal queue RESULT_LATENCY cycles after closing
      while (late_q.size() > 0 && late_q[0].close_cyc + RESULT_LATENCY <= cyc) begin
        pss_exp e = late_q.pop_front();
        e.pops_late = pops;
        e.timed = !taint;
        ideal_q.push_back(e);
      end
      if (!ideal_held) begin
        ideal_beat.delete();
        for (int i = 0; i < BEAT_SLOTS && i < ideal_q.size(); i++) begin
          ideal_beat.push_back(ideal_q[i]);
          if (ideal_q[i].ideal_cyc < 0) ideal_q[i].ideal_cyc = cyc;
        end
      end

      held = prev_valid && prev.rst_n && prev.tvalid === 1'b1 && prev.tready !== 1'b1;
      if (held) begin
        if (p.tvalid !== 1'b1) error("o_axis_tvalid dropped before TREADY");
        else if (p.tdata !== prev.tdata || p.tkeep !== prev.tkeep)
          error("TDATA or TKEEP changed while TREADY low");
      end

      if (p.tvalid === 1'b1) begin
        if (p.tlast !== 1'b1) error("TLAST low on a beat");
        for (int i = 0; i < BEAT_SLOTS; i++) begin
          logic [15:0] keep = p.tkeep[16*i+:16];
          if (keep === 16'hffff && slots == i) slots++;
          else if (keep !== 16'h0000) error($sformatf("TKEEP %h not packed from slot 0", p.tkeep));
        end
        if (slots == 0) error("beat with no valid slot");
        if (!held)
          for (int i = 0; i < slots; i++) take_result(pss_result_t'(p.tdata[RESULT_W*i+:RESULT_W]));
        if (p.tready === 1'b1) begin
          pops += slots;
          for (int i = 0; i < slots; i++)
          done_handles.push_back(p.tdata[RESULT_W*i+SEQ_W+:HANDLE_W]);
        end
      end

      // the ideal stream pops four a beat and holds its beat while TREADY is low
      if (ideal_beat.size() > 0 && p.tready !== 1'b1) ideal_held = 1;
      else begin
        ideal_held = 0;
        for (int i = 0; i < ideal_beat.size(); i++) void'(ideal_q.pop_front());
        ideal_beat.delete();
      end
      if (p.tready !== 1'b1 && (ideal_q.size() > 0 || p.tvalid === 1'b1)) taint = 1;
      else if (taint && ideal_q.size() == 0 &&
               (exp_q.size() == 0 || exp_q[0].close_cyc + RESULT_LATENCY > cyc))
        taint = 0;
    endfunction

    function void take_result(pss_result_t r);
      int j = -1;
      pss_exp e;
      int lat;
      for (int i = 0; i < exp_q.size() && i < 4 * QUEUE_ENTRIES; i++)
      if (exp_q[i].res.seq == r.seq && exp_q[i].res.handle == r.handle) begin
        j = i;
        break;
      end
      if (j < 0) begin
        error($sformatf("unexpected result seq %0d handle %04h", r.seq, r.handle));
        return;
      end
      for (int i = 0; i < j; i++) resolve_lost(exp_q.pop_front());
      e = exp_q.pop_front();
      if (e.maybe_lost) lost_maybe--;
      e.shown_cyc = cyc;
      lat = cyc - e.close_cyc;
      results_seen++;
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      if (lat < RESULT_LATENCY) error($sformatf("result seq %0d after %0d cycles", r.seq, lat));
      if (e.timed) begin
        results_timed++;
        if (e.ideal_cyc > e.close_cyc + RESULT_LATENCY) slipped++;
        else begin
          if (lat < timed_lat_min) timed_lat_min = lat;
          if (lat > timed_lat_max) timed_lat_max = lat;
        end
        if (cyc != e.ideal_cyc)
          error($sformatf(
                "result seq %0d closed in %0d shown in %0d, expected %0d (consumer ready)",
                r.seq,
                e.close_cyc,
                cyc,
                e.ideal_cyc
                ));
      end
      if (e.pops_late >= 0 && e.index - lost - e.pops_late > occupancy_kept_max)
        occupancy_kept_max = e.index - lost - e.pops_late;
      if (e.pops_late >= 0 && e.index - lost - e.pops_late >= QUEUE_ENTRIES + QUEUE_HEAD_MAX)
        error($sformatf(
              "result seq %0d kept with at least %0d results queued",
              r.seq,
              e.index - lost - e.pops_late
              ));
      compare(e, r);
      if (log_results) done_results.push_back(e);
    endfunction

    function void resolve_lost(pss_exp e);
      int occ = e.index - lost - e.pops_early;
      if (e.maybe_lost) lost_maybe--;
      if (occ < QUEUE_ENTRIES)
        error($sformatf("result seq %0d lost with at most %0d results queued", e.res.seq, occ));
      if (occ < occupancy_lost_min) occupancy_lost_min = occ;
      lost++;
      stats[ST_LOST].add(e.close_cyc, e.close_cyc + EVENT_LAG, cyc);
      irq_event(IQ_LOST, e.close_cyc, e.close_cyc + EVENT_LAG);
      done_handles.push_back(e.res.handle);
      if (trace) $display("[%0d] model: seq %0d lost", cyc, e.res.seq);
    endfunction

    function void compare(pss_exp e, pss_result_t r);
      pss_result_t x = e.res;
      string d = "";
      if (r.length !== x.length) d = {d, $sformatf(" length %0d/%0d", r.length, x.length)};
      if (r.match !== x.match) d = {d, $sformatf(" match %08h/%08h", r.match, x.match)};
      if (r.found !== x.found) d = {d, $sformatf(" found %0d/%0d", r.found, x.found)};
      if (r.first_sig !== x.first_sig)
        d = {d, $sformatf(" first_sig %0d/%0d", r.first_sig, x.first_sig)};
      if (r.first_end !== x.first_end)
        d = {d, $sformatf(" first_end %0d/%0d", r.first_end, x.first_end)};
      if (r.epoch !== x.epoch) d = {d, $sformatf(" epoch %0d/%0d", r.epoch, x.epoch)};
      if (r.mac_err !== x.mac_err) d = {d, $sformatf(" mac_err %0d/%0d", r.mac_err, x.mac_err)};
      if (r.bus_err !== x.bus_err) d = {d, $sformatf(" bus_err %0d/%0d", r.bus_err, x.bus_err)};
      if (r.oversize !== x.oversize)
        d = {d, $sformatf(" oversize %0d/%0d", r.oversize, x.oversize)};
      if (r.timeout !== x.timeout) d = {d, $sformatf(" timeout %0d/%0d", r.timeout, x.timeout)};
      if (r.scanned !== x.scanned) d = {d, $sformatf(" scanned %0d/%0d", r.scanned, x.scanned)};
      if (r.reserved1 !== '0 || r.reserved2 !== '0 || r.reserved3 !== '0)
        d = {d, " reserved bits set"};
      if (d != "")
        error($sformatf(
              "result seq %0d handle %04h closed in %0d (%s), seen/expected:%s",
              x.seq,
              x.handle,
              e.close_cyc,
              e.cause.name(),
              d
              ));
    endfunction

    // results that never came: lost if the queue could have been full, else an error
    function void flush();
      while (exp_q.size() > 0) begin
        pss_exp e = exp_q.pop_front();
        if (e.pops_late < 0 || !e.maybe_lost)
          error($sformatf("result seq %0d closed in %0d never seen", e.res.seq, e.close_cyc));
        else resolve_lost(e);
      end
    endfunction

    // commit

    function void narrowed();
      if (commit == null) return;
      commit.done_window.lo = commit.lo;
      commit.done_window.hi = commit.hi + 2;
      if (commit.lo > commit.hi)
        error($sformatf(
              "commit accepted in %0d: completion seen both at or after %0d and before %0d",
              commit.acc,
              commit.lo,
              commit.hi + 1
              ));
    endfunction

    function void commit_progress();
      if (commit == null) return;
      if (commit.wait_frame == null && cyc > commit.hi) begin
        commits_done++;
        if (commit.hi - commit.acc > commit_bound_max) commit_bound_max = commit.hi - commit.acc;
        commit = null;
      end else if (commit.wait_frame != null && cyc > commit.hi) begin
        error($sformatf("commit accepted in %0d passed its bound with its frame open", commit.acc));
        commit.wait_frame = null;
      end
    endfunction

    // host writes, applied in the cycle after acceptance, as the B response is seen

    function void accesses(port_t p);
      if (p.awvalid === 1'b1 && p.awready === 1'b1 && p.wvalid === 1'b1 && p.wready === 1'b1) begin
        pss_access a = new();
        a.write = 1;
        a.acc   = cyc;
        a.addr  = p.awaddr;
        a.data  = p.wdata;
        a.strb  = p.wstrb;
        wr_open.push_back(a);
      end else if ((p.awvalid === 1'b1 && p.awready === 1'b1) ||
                   (p.wvalid === 1'b1 && p.wready === 1'b1))
        error("AW and W accepted in different cycles");
      if (p.arvalid === 1'b1 && p.arready === 1'b1) rd_open.push_back(read_expect(p.araddr));
    endfunction

    function bit refusable(pss_access a);
      if (a.addr >= REG_SIG) return 1;
      return {a.addr[11:2], 2'b00} == REG_COMMIT && a.strb[0] && a.data[0];
    endfunction

    function void write_responses(port_t p);
      if (p.bvalid !== 1'b1 || p.bready !== 1'b1) return;
      if (wr_open.size() == 0) begin
        error("write response without a write");
        return;
      end
      begin
        pss_access a = wr_open.pop_front();
        bit okay;
        if (cyc != a.acc + 1) error($sformatf("write accepted in %0d answered in %0d", a.acc, cyc));
        if (p.bresp !== RESP_OKAY && p.bresp !== RESP_SLVERR)
          error($sformatf("write %03h response %b", a.addr, p.bresp));
        okay = p.bresp === RESP_OKAY;
        if (commit != null && a.acc > commit.acc && refusable(a)) begin
          if (a.acc <= commit.lo) begin
            if (okay)
              error($sformatf(
                    "write %03h accepted in %0d returned OKAY, commit of %0d pending until at least %0d",
                    a.addr,
                    a.acc,
                    commit.acc,
                    commit.lo
                    ));
          end else if (a.acc > commit.hi) begin
            if (!okay) error($sformatf("write %03h refused after the commit completed", a.addr));
          end else if (okay) begin
            commit.hi = a.acc - 1;
            narrowed();
          end else begin
            commit.lo = a.acc;
            narrowed();
          end
        end else if (commit != null && a.acc > commit.acc && a.addr[11:2] == REG_COMMIT[11:2]) begin
          // a write of zero to COMMIT while pending, either response is taken
        end else if (!okay) begin
          error($sformatf("write %03h data %08h refused with no commit pending", a.addr, a.data));
        end
        if (!okay) begin
          irq_event(IQ_REFUSED, a.acc, a.acc + 2);
          refused++;
          return;
        end
        apply_write(a);
      end
    endfunction

    function void apply_write(pss_access a);
      logic [11:0] addr = {a.addr[11:2], 2'b00};
      if (trace) $display("[%0d] model: write %03h %08h strb %h", cyc, addr, a.data, a.strb);
      if (addr >= REG_SIG) begin
        shadow.write(int'(addr[10:6]), int'(addr[5:2]), a.data, a.strb);
      end else if (addr == REG_CTRL) begin
        if (a.strb[0]) begin
          scan_enable = a.data[0];
          if (a.data[1]) begin
            foreach (stats[k]) stats[k].clear(a.acc);
            foreach (sig_counts[i]) sig_counts[i].clear(a.acc);
          end
        end
      end else if (addr == REG_COMMIT) begin
        if (a.strb[0] && a.data[0] && commit == null) begin
          pss_commit c = new();
          c.acc = a.acc;
          c.lo = a.acc + 1;
          c.hi = a.acc + COMMIT_BOUND;
          c.done_window = new(c.lo, c.hi + 2);
          c.wait_frame = open_frame;
          commit = c;
          irq_bits[IQ_COMMIT_DONE].add(c.done_window);
          active = shadow.copy();
          active.build(sig_num);
          epoch = (epoch + 1) % 256;
          generation++;
          if (trace) $display("[%0d] model: commit accepted in %0d, epoch %0d", cyc, a.acc, epoch);
        end
      end else if (addr == REG_IRQ_STATUS) begin
        for (int b = 0; b < IRQS; b++) if (a.strb[b/8] && a.data[b]) irq_bits[b].clear(a.acc);
      end else if (addr == REG_IRQ_ENABLE) begin
        if (a.strb[0]) irq_enable = a.data[IRQS-1:0];
      end else if (addr >= REG_SIG_COUNT && addr < REG_SIG_COUNT + 8 * SIG_COUNT && addr[2] == 0) begin
        sig_counts[int'(addr[7:3])].clear(a.acc);
      end
    endfunction

    // host reads, expected value taken in the acceptance cycle

    function pss_access read_expect(logic [11:0] raw);
      pss_access a = new();
      logic [11:0] addr = {raw[11:2], 2'b00};
      a.write = 0;
      a.acc = cyc;
      a.addr = addr;
      a.exact = 1;
      a.expect_mask = '1;
      a.expect_value = '0;
      if (addr >= REG_SIG) begin
        a.expect_value = shadow.words[int'(addr[10:6])][int'(addr[5:2])];
      end else if (addr >= REG_SIG_COUNT && addr < REG_SIG_COUNT + 8 * SIG_COUNT) begin
        counter_read(a, sig_counts[int'(addr[7:3])], addr[2]);
      end else if (addr >= REG_STAT && addr < REG_STAT + 8 * STATS) begin
        counter_read(a, stats[int'(addr[5:3])], addr[2]);
      end else begin
        case (addr)
          REG_ID: a.expect_value = ID_EXPECTED;
          REG_VERSION: a.expect_value = VERSION_EXPECTED;
          REG_CTRL: a.expect_value = {31'd0, scan_enable};
          REG_STATUS: begin
            a.expect_value = {16'd0, 8'(epoch), 8'd0};
            a.expect_mask  = 32'hffff_fffe;
            a.commit_ref   = commit;
            if (commit == null) a.pending_check = 0;
            else if (a.acc <= commit.acc) a.pending_check = 0;
            else if (a.acc <= commit.lo) a.pending_check = 1;
            else if (a.acc > commit.hi) a.pending_check = 0;
            else a.pending_check = -1;
          end
          REG_IRQ_STATUS: begin
            a.expect_mask = 32'hffff_ffe0;
            foreach (a.irq_value[b]) a.irq_value[b] = irq_value(b, a.acc);
          end
          REG_IRQ_ENABLE: a.expect_value = {27'd0, irq_enable};
          default: a.expect_value = '0;
        endcase
      end
      return a;
    endfunction

    function int irq_value(int b, int r);
      int v = irq_bits[b].value(r);
      if (b == IQ_LOST && v == 0 && lost_maybe > 0) v = -1;
      return v;
    endfunction

    function void counter_read(pss_access a, pss_counter c, bit high);
      longint lo;
      longint hi;
      if (high) begin
        a.exact = 0;
        a.is_count_high = 1;
        a.expect_lo = c.latch_lo;
        a.expect_hi = c.latch_hi;
        return;
      end
      c.range(a.acc, lo, hi);
      if (c == stats[ST_LOST]) hi += lost_maybe;
      a.exact = 0;
      a.is_count_low = 1;
      a.expect_lo = lo;
      a.expect_hi = hi;
      c.latch_lo = lo >> 32;
      c.latch_hi = hi >> 32;
    endfunction

    function void read_responses(port_t p);
      pss_access a;
      if (p.rvalid !== 1'b1 || p.rready !== 1'b1) return;
      if (rd_open.size() == 0) begin
        error("read data without a read");
        return;
      end
      a = rd_open.pop_front();
      if (cyc != a.acc + 1) error($sformatf("read accepted in %0d answered in %0d", a.acc, cyc));
      if (p.rresp !== RESP_OKAY) error($sformatf("read %03h response %b", a.addr, p.rresp));
      if (a.exact) begin
        if ((p.rdata & a.expect_mask) !== (a.expect_value & a.expect_mask))
          error($sformatf(
                "read %03h in %0d returned %08h, expected %08h",
                a.addr,
                a.acc,
                p.rdata,
                a.expect_value
                ));
      end else if (a.is_count_low) begin
        longint v = longint'(p.rdata);
        if (v < (a.expect_lo & 64'hffff_ffff) || v > (a.expect_hi & 64'hffff_ffff))
          error($sformatf(
                "read %03h in %0d returned %0d, expected %0d to %0d",
                a.addr,
                a.acc,
                p.rdata,
                a.expect_lo,
                a.expect_hi
                ));
      end else if (a.is_count_high) begin
        if (longint'(p.rdata) < a.expect_lo || longint'(p.rdata) > a.expect_hi)
          error($sformatf("read %03h (high word latch) returned %0d", a.addr, p.rdata));
      end
      if (a.addr == REG_STATUS) status_seen(a, p.rdata[0]);
      if (a.addr == REG_IRQ_STATUS)
        for (int b = 0; b < IRQS; b++)
        if (a.irq_value[b] >= 0 && p.rdata[b] !== 1'(a.irq_value[b]))
          error($sformatf(
                "IRQ_STATUS bit %0d read %0d in %0d, expected %0d",
                b,
                p.rdata[b],
                a.acc,
                a.irq_value[b]
                ));
    endfunction

    function void status_seen(pss_access a, logic pending);
      pss_commit c = a.commit_ref;
      if (a.pending_check == 1 && pending !== 1'b1)
        error($sformatf(
              "STATUS in %0d shows no commit pending, commit of %0d not done before %0d",
              a.acc,
              c.acc,
              c.lo
              ));
      if (a.pending_check == 0 && pending !== 1'b0)
        error($sformatf("STATUS in %0d shows a commit pending", a.acc));
      if (a.pending_check == -1) begin
        if (pending === 1'b1 && a.acc > c.lo) c.lo = a.acc;
        if (pending === 1'b0 && a.acc - 1 < c.hi) c.hi = a.acc - 1;
        if (c == commit) narrowed();
        else if (c.lo > c.hi)
          error($sformatf("commit of %0d: STATUS disagrees with earlier", c.acc));
      end
    endfunction

    // o_irq, checked where every bit has been certain for a few cycles

    function void check_irq(port_t p);
      int v = 0;
      for (int b = 0; b < IRQS; b++) begin
        int s;
        if (!irq_enable[b]) continue;
        s = irq_value(b, cyc);
        if (s < 0) begin
          v = -1;
          break;
        end
        if (s == 1) v = 1;
      end
      for (int i = 3; i > 0; i--) irq_hist[i] = irq_hist[i-1];
      irq_hist[0] = v;
      if (irq_hist[0] >= 0 && irq_hist[0] == irq_hist[1] && irq_hist[1] == irq_hist[2] &&
          irq_hist[2] == irq_hist[3] && p.irq !== 1'(irq_hist[0]))
        error($sformatf("o_irq %0d, expected %0d", p.irq, irq_hist[0]));
    endfunction

  endclass

endpackage
