// lint cannot follow class members or narrow uses of int arguments,
// and the package holds classes named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package gec_pss_tests_pkg;
  import gec_pss_pkg::*;
  import gec_pss_env_pkg::*;
  import gec_pss_tb_pkg::*;

  localparam int POOL_BYTES = 65536;

  // a signature as the test plants it
  class pss_sigdef;
    logic [SIG_BYTES-1:0][7:0] value;
    logic [SIG_BYTES-1:0][7:0] mask;
    int                        len;
    bit                        nocase;
    int                        win_start;
    int                        win_end;
    bit                        enable     = 1;
  endclass

  class pss_tests;
    pss_api       api;
    pss_model     model;
    pss_mac       mac;
    pss_consumer  cons;
    pss_handles   handles;
    pss_sigdef    sigs           [SIG_COUNT];
    byte unsigned pool           [       ];
    bit           traffic_on;
    int           traffic_min;
    int           traffic_max;
    longint       traffic_sent;
    bit           final_reads                 = 1;
    longint       matched_frames;

    function new(pss_api host_api, pss_mac mac_model, pss_consumer consumer, pss_handles allocator);
      api = host_api;
      model = host_api.model;
      mac = mac_model;
      cons = consumer;
      handles = allocator;
      pool = new[POOL_BYTES];
      foreach (pool[i]) pool[i] = 8'($urandom());
    endfunction

    function int plusarg_int(string name, int fallback);
      int v;
      if ($value$plusargs({name, "=%d"}, v)) return v;
      return fallback;
    endfunction

    // end of a test: bus quiet, every result out, counters read while quiet

    task drain(int limit = 100000);
      int n = 0;
      traffic_on = 0;
      while ((mac.busy() || api.inject_q.size() > 0) && n < limit) begin
        @(api.tick);
        n++;
      end
      cons.ready_pct  = 100;
      cons.stall_left = 0;
      while (n < limit) begin
        @(api.tick);
        n++;
        if (model.open_frame == null && model.commit == null && api.host.idle() &&
            (model.exp_q.size() == 0 ||
             (model.exp_q[0].close_cyc + 200 < api.cyc && model.exp_q[$].close_cyc + 200 < api.cyc)))
          break;
      end
      if (n >= limit) api.error("drain timed out");
      api.wait_cycles(EVENT_LAG + 8);
      model.flush();
      if (final_reads) api.read_counters();
    endtask

    // signatures

    function pss_sigdef text_sig(string s, bit nocase, int win_start = 0,
                                 int win_end = SCAN_LIMIT - 1);
      pss_sigdef d = new();
      d.len = s.len();
      d.nocase = nocase;
      d.win_start = win_start;
      d.win_end = win_end;
      for (int i = 0; i < SIG_BYTES; i++) begin
        d.value[i] = 8'($urandom());
        d.mask[i]  = 8'($urandom());
      end
      for (int i = 0; i < d.len; i++) begin
        d.value[SIG_BYTES-d.len+i] = s[i];
        d.mask[SIG_BYTES-d.len+i]  = 8'hff;
      end
      return d;
    endfunction

    // random length, bytes, masks, case flag and window; unused slots carry garbage
    function pss_sigdef rand_sig(int frame_max);
      pss_sigdef d = new();
      int r = $urandom_range(99);
      d.len = r < 10 ? $urandom_range(2, 3) : r < 60 ? $urandom_range(4, 8) : $urandom_range(9, 16);
      d.nocase = $urandom_range(99) < 25;
      for (int i = 0; i < SIG_BYTES; i++) begin
        d.value[i] = d.nocase && $urandom_range(1) ?
            8'($urandom_range(8'h41, 8'h5a)) | 8'($urandom_range(1) << 5) : 8'($urandom());
        d.mask[i] = 8'($urandom());
      end
      for (int i = SIG_BYTES - d.len; i < SIG_BYTES; i++) begin
        int m = $urandom_range(99);
        d.mask[i] = m < 80 ? 8'hff : m < 88 ? 8'hf0 : m < 95 ? 8'h0f : m < 98 ? 8'h00 :
            8'($urandom());
      end
      r = $urandom_range(99);
      if (r < 30) begin
        d.win_start = 0;
        d.win_end   = SCAN_LIMIT - 1;
      end else if (r < 55) begin
        d.win_start = 0;
        d.win_end   = $urandom_range(frame_max - 1);
      end else if (r < 97) begin
        d.win_start = $urandom_range(frame_max - 1);
        d.win_end   = d.win_start + $urandom_range(frame_max - 1 - d.win_start);
      end else begin
        d.win_end   = $urandom_range(frame_max - 2);
        d.win_start = d.win_end + 1;
      end
      return d;
    endfunction

    task program_sig(int i, pss_sigdef d);
      sigs[i] = d;
      api.sig_write(i, d.value, d.mask, d.len, d.nocase, d.win_start, d.win_end, d.enable);
    endtask

    task program_random(int frame_max);
      for (int i = 0; i < SIG_COUNT; i++) program_sig(i, rand_sig(frame_max));
    endtask

    task scan_on();
      api.reg_wr(REG_CTRL, 32'h1);
    endtask

    // one occurrence of signature i at start q, masked bits and letter case random
    function void plant(ref byte unsigned data[], input int i, input int q);
      pss_sigdef d = sigs[i];
      if (d == null || q < 0 || q + d.len > data.size()) return;
      for (int s = SIG_BYTES - d.len; s < SIG_BYTES; s++) begin
        byte unsigned b = (d.value[s] & d.mask[s]) | (8'($urandom()) & ~d.mask[s]);
        if (d.nocase && d.mask[s] == 8'hff && fold(
                b, 1
            ) >= 8'h61 && fold(
                b, 1
            ) <= 8'h7a && $urandom_range(
                1
            ))
          b = b ^ 8'h20;
        data[q+s-(SIG_BYTES-d.len)] = b;
      end
    endfunction

    // a start near the window, a segment or a cycle boundary, or anywhere
    function int pick_start(int i, int frame_len);
      pss_sigdef d = sigs[i];
      int hi;
      int r = $urandom_range(99);
      int q;
      int lo_w;
      int hi_w;
      if (d == null) return -1;
      hi   = frame_len - d.len;
      lo_w = d.win_start;
      hi_w = d.win_end < hi ? d.win_end : hi;
      if (hi < 0) return -1;
      if (r < 35 && lo_w <= hi_w) q = $urandom_range(lo_w, hi_w);
      else if (r < 55) q = 64 * $urandom_range(frame_len / 64) - $urandom_range(1, 15);
      else if (r < 65) q = 256 * $urandom_range(frame_len / 256) - $urandom_range(1, 15);
      else if (r < 75) q = d.win_start;
      else if (r < 85) q = d.win_end;
      else if (r < 90) q = d.win_start - 1;
      else if (r < 95) q = d.win_end + 1;
      else q = $urandom_range(hi);
      if (q < 0) q = 0;
      if (q > hi) q = hi;
      return q;
    endfunction

    function void fill(ref byte unsigned data[], input int len);
      int base = $urandom_range(POOL_BYTES - 1);
      data = new[len];
      for (int i = 0; i < len; i++) data[i] = pool[(base+i)%POOL_BYTES];
    endfunction

    function void make_frame(ref byte unsigned data[], input int len, input int plants = -1);
      int n = plants >= 0 ? plants : $urandom_range(3);
      fill(data, len);
      for (int p = 0; p < n; p++) begin
        int i = $urandom_range(SIG_COUNT - 1);
        plant(data, i, pick_start(i, len));
      end
    endfunction

    task send(int len, bit err = 0, int plants = -1);
      byte unsigned d[];
      make_frame(d, len, plants);
      mac.send(d, err);
    endtask

    // traffic in the background until traffic_on drops
    task traffic(int min_len, int max_len, int err_pct = 0);
      traffic_on = 1;
      fork
        begin
          while (traffic_on) begin
            if (mac.txq.size() < 8) begin
              send($urandom_range(min_len, max_len), $urandom_range(99) < err_pct);
              traffic_sent++;
            end else @(api.tick);
          end
        end
      join_none
    endtask

    // bus cycles built by hand

    function void put_seg(ref bus_t b, input int k, input byte unsigned data[], input int seg,
                          input bit sop, input bit eop, input logic [HANDLE_W-1:0] handle,
                          input bit err = 0);
      int nseg = (data.size() + SEG_BYTES - 1) / SEG_BYTES;
      b.valid[k] = 1;
      b.sop[k]   = sop;
      b.eop[k]   = eop;
      for (int j = 0; j < SEG_BYTES; j++)
      if (seg * SEG_BYTES + j < data.size()) b.data[k][8*j+:8] = data[seg*SEG_BYTES+j];
      if (sop) b.handle[k] = handle;
      if (eop) begin
        b.empty[k] = EMPTY_W'(nseg * SEG_BYTES - data.size());
        b.err[k]   = err;
      end
    endfunction

    function void single(ref bus_t b, input int k, input int len = 64);
      byte unsigned d[];
      make_frame(d, len);
      put_seg(b, k, d, 0, 1, 1, handles.alloc());
    endfunction

    function void stray_seg(ref bus_t b, input int k, input bit eop = 0);
      b.valid[k] = 1;
      b.sop[k]   = 0;
      b.eop[k]   = eop;
    endfunction

    // a frame laid out at a fixed number of segments a cycle, first slot given
    function void script_frame(ref bus_t q[$], input byte unsigned data[], input int per_cycle,
                               input bit eop = 1, input int seg_limit = -1);
      int nseg = (data.size() + SEG_BYTES - 1) / SEG_BYTES;
      logic [HANDLE_W-1:0] h = handles.alloc();
      bus_t b = idle_bus();
      int k = 0;
      if (seg_limit >= 0 && seg_limit < nseg) nseg = seg_limit;
      for (int s = 0; s < nseg; s++) begin
        put_seg(b, k, data, s, s == 0, eop && s == nseg - 1, h);
        k++;
        if (k == per_cycle || s == nseg - 1) begin
          q.push_back(b);
          b = idle_bus();
          k = 0;
        end
      end
    endfunction

    task wait_inject();
      while (api.inject_q.size() > 0) @(api.tick);
    endtask

    task setup_random(int frame_max);
      program_random(frame_max);
      api.commit_now();
      scan_on();
    endtask

    // tests

    task test_smoke();
      program_sig(0, text_sig("GET ", 0));
      program_sig(1, text_sig("host:", 1));
      program_sig(2, text_sig("payload", 0, 20, 200));
      program_sig(3, rand_sig(1500));
      api.commit_now();
      scan_on();
      for (int i = 0; i < 60; i++) send($urandom_range(64, 1500), i % 17 == 5);
      drain();
      if (model.results_seen != 60) api.error($sformatf("%0d results", model.results_seen));
    endtask

    task test_random();
      int n = plusarg_int("FRAMES", 3000);
      setup_random(3000);
      mac.gap_pct = 10;
      cons.ready_pct = 80;
      for (int i = 0; i < n; i++) begin
        int r = $urandom_range(999);
        if (r < 15) begin
          pss_txframe f = new();
          make_frame(f.data, $urandom_range(128, 3000));
          f.cut = $urandom_range(1, f.data.size() / 64);
          mac.push(f);
        end else if (r < 25) mac.stray($urandom_range(1, 3));
        else if (r < 28) mac.pause($urandom_range(1, 40));
        else if (r < 130) send($urandom_range(1, 63));
        else send($urandom_range(64, 3000), $urandom_range(99) < 5);
        while (mac.txq.size() > 8) @(api.tick);
        if (i % 700 == 350) begin
          for (int j = 0; j < 3; j++) program_sig($urandom_range(SIG_COUNT - 1), rand_sig(3000));
          api.commit_now();
        end
        if (i % 500 == 499) api.reg_wr(REG_CTRL, {31'd0, 1'($urandom_range(3) != 0)});
      end
      drain();
    endtask

    task report_target(string name, longint frames);
      $display(
          "%s: frames %0d, results %0d, lost %0d, latency %0d to %0d cycles (target at most %0d, identical), %0.3f frames a cycle, %0d frames with a match",
          name, frames, model.results_seen, model.lost, model.lat_min, model.lat_max,
          LATENCY_TARGET, mac.rate(), matched_frames);
      if (model.results_seen != frames)
        api.error($sformatf("%0d results for %0d frames", model.results_seen, frames));
      if (model.lost != 0) api.error($sformatf("%0d results lost", model.lost));
      if (model.lat_min != model.lat_max || model.lat_max > LATENCY_TARGET)
        api.error($sformatf("latency %0d to %0d", model.lat_min, model.lat_max));
    endtask

    task count_matches();
      model.log_results = 1;
      fork
        forever begin
          @(api.tick);
          while (model.done_results.size() > 0) begin
            pss_exp e = model.done_results.pop_front();
            if (e.res.match != 0) matched_frames++;
          end
        end
      join_none
    endtask

    // 64-byte frames at 400GbE with 32 signatures
    task test_target_64b();
      int n = plusarg_int("FRAMES", 200000);
      setup_random(64);
      count_matches();
      mac.pace = 1;
      mac.clear_rate();
      model.clear_figures();
      for (int i = 0; i < n; i++) begin
        send(64, $urandom_range(999) < 5, $urandom_range(2));
        while (mac.txq.size() > 16) @(api.tick);
      end
      drain();
      report_target("target_64b", longint'(n));
    endtask

    // 64 to 9,600-byte frames at line rate, gaps inside long frames
    task test_target_mix();
      int n = plusarg_int("FRAMES", 200000);
      setup_random(9600);
      count_matches();
      mac.pace = 1;
      mac.gap_pct = 3;
      mac.clear_rate();
      model.clear_figures();
      for (int i = 0; i < n; i++) begin
        send($urandom_range(64, 9600), $urandom_range(999) < 5, $urandom_range(4));
        while (mac.txq.size() > 4) @(api.tick);
      end
      drain();
      report_target("target_mix", longint'(n));
    endtask

    // commits under line-rate traffic, each frame on the table of its SOP
    task test_target_commit();
      int n = plusarg_int("COMMITS", 1000);
      int slow = 0;
      int done_max = 0;
      setup_random(9600);
      model.clear_figures();
      mac.pace = 1;
      traffic(64, 9600, 1);
      for (int c = 0; c < n; c++) begin
        int acc;
        int done_read;
        int changes = $urandom_range(1, 3);
        for (int j = 0; j < changes; j++) begin
          int i = $urandom_range(SIG_COUNT - 1);
          if ($urandom_range(9) == 0) begin
            sigs[i] = null;
            api.sig_disable(i);
          end else program_sig(i, rand_sig(9600));
        end
        api.commit_wait(acc, done_read);
        if (done_read - acc > done_max) done_max = done_read - acc;
        if (done_read < 0 || done_read - acc > COMMIT_BOUND + 1) slow++;
      end
      drain();
      $display(
          "target_commit: commits %0d, frames %0d, results %0d, lost %0d, completion seen within %0d cycles of acceptance (bound %0d), model completion bound %0d, final epoch %0d",
          n, traffic_sent, model.results_seen, model.lost, done_max, COMMIT_BOUND,
          model.commit_bound_max, model.epoch);
      if (model.commits_done < n)
        api.error($sformatf("%0d commits completed in the model", model.commits_done));
      if (slow != 0) api.error($sformatf("%0d commits past the bound", slow));
      if (model.lost != 0) api.error("results lost");
    endtask

    // PS1: an SOP in slot 0 closes an open frame while four single-segment frames end
    function void five_pair(ref bus_t q[$], input bit four_after = 0, input int idle_after = 0);
      bus_t a = idle_bus();
      bus_t b = idle_bus();
      byte unsigned d[];
      for (int k = 0; k < 3; k++) single(a, k);
      make_frame(d, 256);
      put_seg(a, 3, d, 0, 1, 0, handles.alloc());
      for (int k = 0; k < 4; k++) single(b, k);
      q.push_back(a);
      q.push_back(b);
      if (four_after) begin
        bus_t c = idle_bus();
        for (int k = 0; k < 4; k++) single(c, k);
        q.push_back(c);
        c = idle_bus();
        for (int k = 0; k < 4; k++) single(c, k);
        q.push_back(c);
      end
      for (int i = 0; i < idle_after; i++) q.push_back(idle_bus());
    endfunction

    task test_ps1_five();
      int reps = plusarg_int("REPS", 200);
      setup_random(64);
      model.clear_figures();
      api.inject_only = 1;

      // once, alone
      five_pair(api.inject_q);
      wait_inject();
      api.wait_cycles(30);
      if (model.five_cycles != 1) api.error("no five-result cycle formed");
      if (model.slipped != 1)
        api.error($sformatf("%0d results slipped, expected 1", model.slipped));

      // repeated back to back, and with runs of four after
      for (int r = 0; r < reps; r++) begin
        five_pair(api.inject_q, r % 3 == 2);
        if (r % 50 == 49) wait_inject();
      end
      wait_inject();
      api.wait_cycles(30);

      // under backpressure
      cons.ready_pct = 50;
      for (int r = 0; r < reps; r++) begin
        five_pair(api.inject_q, r % 2 == 1, 6);
        if (r % 50 == 49) wait_inject();
      end
      wait_inject();
      drain();
      $display(
          "ps1_five: %0d five-result cycles, %0d results, %0d slipped one cycle, %0d lost, latency %0d to %0d with the queue empty",
          model.five_cycles, model.results_seen, model.slipped, model.lost, model.timed_lat_min,
          model.timed_lat_max);
      if (model.five_cycles != 1 + 2 * reps) api.error("five-result cycles missing");
      if (model.lost != 0) api.error("results lost");
      if (model.timed_lat_min != RESULT_LATENCY || model.timed_lat_max != RESULT_LATENCY)
        api.error("latency not 10 with the queue empty");
    endtask

    // PS2: a long frame on the old bank ends in slot 0 while three new-bank frames end with it
    task test_ps2_epoch();
      pss_exp got[$];
      model.log_results = 1;
      program_sig(0, text_sig("OLDTABLE", 0));
      sigs[1] = text_sig("NEWTABLE", 0);
      sigs[1].enable = 0;
      program_sig(1, sigs[1]);
      api.commit_now();
      scan_on();
      api.inject_only = 1;
      for (int r = 0; r < 6; r++) begin
        byte unsigned long_frame[];
        bus_t q[$];
        bus_t last;
        pss_axil_req c;
        int wait_cycles;

        // the new table swaps the two signatures
        api.sig_write(r % 2, sigs[r%2].value, sigs[r%2].mask, 8, 0, 0, SCAN_LIMIT - 1, 0);
        api.sig_write(1 - r % 2, sigs[1-r%2].value, sigs[1-r%2].mask, 8, 0, 0, SCAN_LIMIT - 1, 1);
        fill(long_frame, 9600);
        plant(long_frame, 0, 100);
        plant(long_frame, 1, 9000);
        script_frame(q, long_frame, 2, 1);
        last = q.pop_back();
        for (int k = 1; k < 4; k++) begin
          byte unsigned d[];
          fill(d, 64);
          plant(d, 0, 3);
          plant(d, 1, 40);
          put_seg(last, k, d, 0, 1, 1, handles.alloc());
        end
        foreach (q[i]) api.inject_q.push_back(q[i]);
        wait_cycles = 5 + 7 * r;
        api.wait_cycles(wait_cycles);
        c = api.post_write(REG_COMMIT, 32'h1);
        api.wait_done(c);
        if (c.resp !== RESP_OKAY) api.error("commit refused");
        api.inject_q.push_back(last);
        wait_inject();
        api.wait_cycles(40);
        while (model.done_results.size() > 0) got.push_back(model.done_results.pop_front());
        if (got.size() < 4) api.error("results of the closing cycle missing");
        else begin
          pss_exp e0 = got[got.size()-4];
          for (int i = got.size() - 3; i < got.size(); i++) begin
            if (got[i].close_cyc != e0.close_cyc) api.error("four results not closed together");
            if (got[i].res.epoch == e0.res.epoch) api.error("long and short frames share an epoch");
            if (got[i].res.match == e0.res.match) api.error("long and short frames share a table");
          end
          $display(
              "ps2_epoch: closing cycle %0d, long frame epoch %0d match %08h, short frames epoch %0d match %08h",
              e0.close_cyc, e0.res.epoch, e0.res.match, got[$].res.epoch, got[$].res.match);
        end
        got.delete();
        api.poll_done();
      end
      drain();
    endtask

    // PS3: a commit while a frame never ends
    task test_ps3_timeout();
      bus_t q[$];
      byte unsigned d[];
      pss_axil_req c;
      int acc;
      int done_read = -1;
      bus_t b;
      setup_random(2000);
      model.log_results = 1;
      api.inject_only   = 1;

      // ten segments, two a cycle, then nothing for the frame
      make_frame(d, 2000);
      script_frame(q, d, 2, 0, 10);
      foreach (q[i]) api.inject_q.push_back(q[i]);
      api.wait_cycles(3);
      program_sig(5, rand_sig(2000));
      c = api.post_write(REG_COMMIT, 32'h1);
      api.wait_done(c);
      acc = c.acc;
      for (int i = 0; i < 100 && done_read < 0; i++) begin
        pss_axil_req r = api.post_read(REG_STATUS);
        api.wait_done(r);
        if (r.data[0] === 1'b0) done_read = r.acc;
      end
      $display(
          "ps3_timeout: commit accepted in %0d, first STATUS without pending in %0d, %0d cycles (bound %0d)",
          acc, done_read, done_read - acc, COMMIT_BOUND);
      if (done_read < 0 || done_read - acc > COMMIT_BOUND + 2)
        api.error("commit not completed in bound");

      // later segments of the timed-out frame are ignored, its EOP too
      b = idle_bus();
      stray_seg(b, 1);
      stray_seg(b, 2);
      api.inject_q.push_back(b);
      b = idle_bus();
      stray_seg(b, 0, 1);
      api.inject_q.push_back(b);
      wait_inject();
      api.wait_cycles(20);
      if (model.done_results.size() == 0 || !model.done_results[$].res.timeout)
        api.error("no time-out result");
      else if (model.done_results[$].res.length != 640)
        api.error($sformatf("time-out length %0d", model.done_results[$].res.length));

      // time-out edges: EOP in the last cycle before, and in the time-out cycle
      for (int edge_case = 0; edge_case < 2; edge_case++) begin
        q.delete();
        make_frame(d, 200);
        script_frame(q, d, 1, 1);
        b = q.pop_back();
        for (int i = 0; i < TIMEOUT_LIMIT - 4 + edge_case; i++) q.push_back(idle_bus());
        q.push_back(b);
        foreach (q[i]) api.inject_q.push_back(q[i]);
        wait_inject();
      end

      // an SOP after a time-out with no EOP counts a bus error and forms one result
      q.delete();
      make_frame(d, 640);
      script_frame(q, d, 1, 0, 3);
      for (int i = 0; i < TIMEOUT_LIMIT + 5; i++) q.push_back(idle_bus());
      make_frame(d, 128);
      script_frame(q, d, 2, 1);
      b = idle_bus();
      stray_seg(b, 3);
      q.push_back(b);
      foreach (q[i]) api.inject_q.push_back(q[i]);
      wait_inject();
      drain();
    endtask

    // PS4: the 16,384-byte scan limit
    task test_ps4_window();
      int lens[6] = '{16384, 20000, 16385, 16383, 16320, 20000};
      model.log_results = 1;
      program_sig(0, text_sig("ENDS", 0, 0, SCAN_LIMIT - 1));
      program_sig(1, text_sig("CROS", 0, 0, SCAN_LIMIT - 1));
      program_sig(2, text_sig("FAR!", 0, 0, SCAN_LIMIT - 1));
      program_sig(3, text_sig("Z", 0, SCAN_LIMIT - 1, SCAN_LIMIT - 1));
      program_sig(4, text_sig("EDGE", 1, SCAN_LIMIT - 4, SCAN_LIMIT - 4));
      program_sig(5, text_sig("LAST", 0, 0, SCAN_LIMIT - 5));
      api.commit_now();
      scan_on();
      // one signature per frame: ends at 16,383, crosses it, far beyond, a one-byte window
      // at 16,383, a window of one start, and a window that ends one start early
      for (int pace = 0; pace < 2; pace++) begin
        mac.pace = pace;
        foreach (lens[f])
        for (int c = 0; c < 6; c++) begin
          byte unsigned d[];
          int starts[6] = '{
              SCAN_LIMIT - 4,
              SCAN_LIMIT - 2,
              17000,
              SCAN_LIMIT - 1,
              SCAN_LIMIT - 4,
              SCAN_LIMIT - 4
          };
          fill(d, lens[f]);
          foreach (d[i]) if (d[i] == "Z") d[i] = 8'h00;
          plant(d, c, starts[c]);
          mac.send(d);
        end
        while (mac.busy()) @(api.tick);
        api.wait_cycles(40);
      end
      while (model.done_results.size() > 0) begin
        pss_exp e = model.done_results.pop_front();
        bit full = e.res.length == SCAN_LIMIT;
        $display("ps4_window: length %0d oversize %0d match %08h first_sig %0d first_end %0d",
                 e.res.length, e.res.oversize, e.res.match, e.res.first_sig, e.res.first_end);
        if (e.res.match[1] || e.res.match[2] || e.res.match[5])
          api.error($sformatf("match %08h past the scan limit or the window", e.res.match));
        if (full && e.index % 6 == 0 && !e.res.match[0])
          api.error("signature ending at 16,383 missed");
        if (full && e.index % 6 == 3 && !e.res.match[3])
          api.error("one-byte window at 16,383 missed");
        if (full && e.index % 6 == 4 && !e.res.match[4]) api.error("window of one start missed");
        if (e.res.match != 0 && e.res.first_end != SCAN_LIMIT - 1)
          api.error("first end not 16,383");
      end
      drain();
    endtask

    // refusal while pending and in the completion cycle
    task test_slverr();
      int first_ok = -1;
      logic [31:0] v;
      logic [1:0] resp;
      bus_t q[$];
      byte unsigned d[];
      setup_random(2000);

      // sweep a table write and a STATUS read together over the cycles after the commit
      for (int k = 2; k < 40; k++) begin
        int t0 = api.cyc;
        pss_axil_req c = api.post_write(REG_COMMIT, 32'h1);
        pss_axil_req w = api.post_write(
            REG_SIG + 12'(64 * (k % 32)), 32'h1234_0000 + k, t0 + 1 + k
        );
        pss_axil_req r = api.post_read(REG_STATUS, t0 + 1 + k);
        api.wait_done(c);
        if (c.resp !== RESP_OKAY) api.error("commit refused with none pending");
        api.wait_done(w);
        api.wait_done(r);
        if (w.acc != c.acc + k || r.acc != c.acc + k) api.error("sweep access not placed");
        if ((w.resp === RESP_SLVERR) != (r.data[0] === 1'b1))
          api.error(
              $sformatf(
              "write %0d cycles after commit: response %b, STATUS pending %0d", k, w.resp, r.data[0]
              ));
        if (w.resp === RESP_OKAY && first_ok < 0) first_ok = k;
        api.wait_cycles(160);
        api.reg_read(REG_SIG + 12'(64 * (k % 32)), v);
      end
      $display("slverr: first write taken %0d cycles after the commit acceptance", first_ok);
      if (first_ok < 0) api.error("commit never completed on an idle bus");

      // a long open frame holds the commit, every table write and commit is refused
      api.inject_only = 1;
      make_frame(d, 9600);
      script_frame(q, d, 1, 1);
      foreach (q[i]) api.inject_q.push_back(q[i]);
      api.wait_cycles(4);
      api.reg_wr(REG_COMMIT, 32'h1);
      for (int i = 0; i < 10; i++) begin
        api.reg_write(REG_SIG + 12'(64 * i + 4 * (i % 16)), $urandom(), resp);
        if (resp !== RESP_SLVERR) api.error("table write taken while pending");
      end
      api.reg_write(REG_COMMIT, 32'h1, resp);
      if (resp !== RESP_SLVERR) api.error("second commit taken while pending");

      // table reads while pending return the new active bank
      for (int i = 0; i < 10; i++) api.reg_read(REG_SIG + 12'(64 * i + 4 * (i % 16)), v);
      api.reg_write(REG_CTRL, 32'h1, resp);
      if (resp !== RESP_OKAY) api.error("CTRL write refused while pending");
      api.reg_read(REG_IRQ_STATUS, v);
      if (v[IQ_REFUSED] !== 1'b1) api.error("IRQ_REFUSED not set");
      wait_inject();
      while (model.commit != null) @(api.tick);
      api.reg_write(REG_COMMIT, 32'h0, resp);
      if (resp !== RESP_OKAY) api.error("write of zero to COMMIT refused");

      // bit 0 without its byte strobe requests nothing
      api.reg_write(REG_COMMIT, 32'h1, resp, 4'b1110);
      if (resp !== RESP_OKAY) api.error("COMMIT write without byte 0 refused");
      api.reg_read(REG_STATUS, v);
      for (int i = 0; i < 10; i++) api.reg_read(REG_SIG + 12'(64 * i + 4 * (i % 16)), v);
      drain();
    endtask

    // SCAN_ENABLE toggled against dense 64-byte traffic
    task test_scan_enable();
      setup_random(64);
      traffic(64, 64);
      for (int i = 0; i < 300; i++) begin
        api.reg_wr(REG_CTRL, {31'd0, 1'(i % 2)});
        api.wait_cycles($urandom_range(0, 12));
      end
      traffic_on = 0;
      api.wait_cycles(2);
      traffic(64, 1500);
      for (int i = 0; i < 100; i++) begin
        api.reg_wr(REG_CTRL, {31'd0, 1'(i % 2)});
        api.wait_cycles($urandom_range(0, 40));
      end
      drain();
    endtask

    // case folding only on letters
    task test_nocase();
      string texts[$] = '{"hello", "HeLLo", "@", "`", "[", "{", "Zz", "aZ", "~^", "q@Q"};
      string frames[$] = '{
          "HELLO",
          "hello",
          "HeLLo",
          "hElLo",
          "@",
          "`",
          "[",
          "{",
          "ZZ",
          "zz",
          "Az",
          "az",
          "~^",
          "~~",
          "Q@q",
          "q`Q",
          "^",
          "~"
      };
      pss_exp got[$];
      model.log_results = 1;
      foreach (texts[i]) program_sig(2 * i, text_sig(texts[i], 1));
      foreach (texts[i]) program_sig(2 * i + 1, text_sig(texts[i], 0));

      // masks with bit 5 clear, case folded and not
      program_sig(20, text_sig("mask", 1));
      sigs[20].mask[12] = 8'hdf;
      program_sig(20, sigs[20]);
      program_sig(21, text_sig("MASK", 0));
      sigs[21].mask[13] = 8'hdf;
      program_sig(21, sigs[21]);
      api.commit_now();
      scan_on();
      foreach (frames[f]) begin
        byte unsigned d[];
        d = new[64];
        foreach (d[i]) d[i] = 8'h2e;
        for (int i = 0; i < frames[f].len(); i++) d[10+i] = frames[f][i];
        mac.send(d);
      end
      for (int i = 0; i < 400; i++) begin
        byte unsigned d[];
        fill(d, 64);
        foreach (d[j]) d[j] = 8'($urandom_range(8'h3f, 8'h7f));
        mac.send(d);
      end
      drain();
      while (model.done_results.size() > 0) got.push_back(model.done_results.pop_front());
      if (got.size() < frames.size()) api.error("results missing");
      else begin
        // a few independent of the model: sig 0 nocase "hello", 1 exact "hello", 4 nocase "@"
        if (!got[0].res.match[0] || got[0].res.match[1]) api.error("HELLO against hello");
        if (!got[2].res.match[0] || !got[2].res.match[3]) api.error("HeLLo");
        if (!got[4].res.match[4] || got[4].res.match[6]) api.error("@ against a back quote");
        if (got[5].res.match[4] || !got[5].res.match[6]) api.error("back quote against @");
        if (got[7].res.match[8] || !got[7].res.match[10]) api.error("{ against [");
      end
    endtask

    // statistics, counters, latches, clears and interrupts
    task test_stats_irq();
      logic [31:0] v;
      logic [ 1:0] resp;
      setup_random(1500);
      api.reg_wr(REG_IRQ_ENABLE, 32'h1f);

      // high word before any low read, and after
      api.reg_read(REG_STAT + 4, v);
      api.reg_read(REG_SIG_COUNT + 4, v);

      // every kind of event
      for (int i = 0; i < 400; i++) begin
        int r = $urandom_range(99);
        if (r < 5) begin
          pss_txframe f = new();
          make_frame(f.data, 640);
          f.cut = 3;
          mac.push(f);
        end else if (r < 10) mac.stray(1);
        else send($urandom_range(64, 1500), r < 20);
      end
      drain();

      // one counter cleared alone, then all
      for (int i = 0; i < SIG_COUNT; i += 5) api.reg_wr(REG_SIG_COUNT + 12'(8 * i), 32'h0);
      api.read_counters();
      api.reg_wr(REG_CTRL, 32'h3);
      api.read_counters();

      // clears under traffic
      for (int i = 0; i < 300; i++) send($urandom_range(64, 600), i % 9 == 0);
      api.wait_cycles(30);
      api.reg_wr(REG_CTRL, 32'h3);
      api.reg_wr(REG_SIG_COUNT + 12'(8 * 7), 32'h0);
      api.reg_wr(REG_IRQ_STATUS, 32'h1f);
      drain();

      // interrupt status: write one to clear, enable gating
      api.reg_wr(REG_IRQ_STATUS, 32'h1f);
      api.reg_read(REG_IRQ_STATUS, v);
      api.reg_wr(REG_IRQ_ENABLE, 32'h0);
      mac.stray(1);
      api.wait_cycles(40);
      api.reg_read(REG_IRQ_STATUS, v);
      if (v[IQ_DISCARD] !== 1'b1) api.error("IRQ_DISCARD not set");
      api.wait_cycles(10);
      api.reg_wr(REG_IRQ_ENABLE, 32'h10);
      api.wait_cycles(10);
      api.reg_wr(REG_IRQ_STATUS, 32'h10);
      api.wait_cycles(10);
      api.commit_now();
      api.reg_wr(REG_IRQ_ENABLE, 32'h1);
      api.wait_cycles(10);
      api.reg_read(REG_IRQ_STATUS, v);
      if (v[IQ_COMMIT_DONE] !== 1'b1) api.error("IRQ_COMMIT_DONE not set");
      api.reg_wr(REG_IRQ_STATUS, 32'h1);

      // identification, unmapped and partial writes
      api.reg_read(REG_ID, v);
      api.reg_read(REG_VERSION, v);
      api.reg_read(12'h07c, v);
      api.reg_read(12'h1f0, v);
      api.reg_write(12'h07c, 32'hffff_ffff, resp);
      api.reg_read(12'h07c, v);
      api.reg_wr(REG_SIG + 12'(64 * 3 + 4 * 9), 32'hffff_ffff, 4'b0101);
      api.reg_wr(REG_SIG + 12'(64 * 3 + 4 * 12), 32'hffff_ffff);
      api.reg_read(REG_SIG + 12'(64 * 3 + 4 * 9), v);
      api.reg_read(REG_SIG + 12'(64 * 3 + 4 * 12), v);
      api.reg_read(REG_SIG + 12'(64 * 3 + 4 * 9) + 12'h2, v);
      api.reg_read(REG_CTRL, v);
      drain();
    endtask

    // consumer stalls to loss, then recovery
    task test_backpressure();
      int stall = plusarg_int("STALL", 2000);
      longint lost_count;
      logic [31:0] v;
      setup_random(64);
      api.reg_wr(REG_IRQ_ENABLE, 32'h4);

      // random backpressure below the queue limit
      cons.ready_pct = 60;
      for (int i = 0; i < 3000; i++) begin
        send(64);
        while (mac.txq.size() > 16) @(api.tick);
      end
      while (mac.busy()) @(api.tick);
      cons.ready_pct = 100;
      api.wait_cycles(100);
      if (model.lost != 0) api.error("results lost under light backpressure");

      // a long stall at 64-byte line rate
      cons.stall_left = stall;
      for (int i = 0; i < 2 * stall; i++) begin
        send(64);
        while (mac.txq.size() > 16) @(api.tick);
      end
      while (mac.busy()) @(api.tick);
      api.wait_cycles(200);
      $display(
          "backpressure: stall of %0d cycles at 64-byte line rate, %0d results lost, queue held up to %0d results, first loss at %0d queued",
          stall, model.lost, model.occupancy_kept_max, model.occupancy_lost_min);
      if (model.lost == 0) api.error("no result lost in a long stall");

      // four frames a cycle into a stalled consumer
      mac.pace = 0;
      cons.stall_left = 500;
      for (int i = 0; i < 4000; i++) begin
        send(64);
        while (mac.txq.size() > 16) @(api.tick);
      end
      mac.pace = 1;
      for (int i = 0; i < 500; i++) send($urandom_range(64, 300));
      drain();
      api.stat_read(ST_LOST, lost_count);
      api.reg_read(REG_IRQ_STATUS, v);
      $display("backpressure: %0d lost in all, STAT_LOST %0d, IRQ_LOST %0d, later results in order",
               model.lost, lost_count, v[IQ_LOST]);
      if (lost_count != longint'(model.lost))
        api.error("STAT_LOST differs from the results missing");
      if (v[IQ_LOST] !== 1'b1) api.error("IRQ_LOST not set");
    endtask

    // illegal traffic mixed with legal frames
    task test_bus_rules();
      setup_random(3000);
      api.reg_wr(REG_IRQ_ENABLE, 32'h18);
      for (int i = 0; i < 1500; i++) begin
        int r = $urandom_range(99);
        if (r < 8) begin
          pss_txframe f = new();
          make_frame(f.data, $urandom_range(128, 3000));
          f.cut = $urandom_range(1, f.data.size() / 64);
          mac.push(f);
          if (r < 2) mac.pause($urandom_range(100, 160));
        end else if (r < 14) mac.stray($urandom_range(1, 4));
        else send($urandom_range(64, 3000), r < 24);
        while (mac.txq.size() > 8) @(api.tick);
      end
      drain();
    endtask

    // four frames starting in one cycle, sustained
    task test_burst4();
      setup_random(1500);
      mac.pace = 0;
      model.clear_figures();
      for (int i = 0; i < 4000; i++) begin
        send(64);
        while (mac.txq.size() > 16) @(api.tick);
      end
      for (int i = 0; i < 300; i++) send($urandom_range(1, 4) * 64 - $urandom_range(0, 63));
      while (mac.busy()) @(api.tick);
      api.wait_cycles(50);
      $display("burst4: %0d results, latency %0d to %0d, up to %0d results in one cycle",
               model.results_seen, model.lat_min, model.lat_max, model.batch_max);
      if (model.lat_min != RESULT_LATENCY || model.lat_max != RESULT_LATENCY)
        api.error("latency not constant at four frames a cycle");
      if (model.batch_max != 4) api.error("no cycle with four results");
      drain();
    endtask

    // reset in the middle of traffic, several times
    task test_reset_mid();
      for (int r = 0; r < 6; r++) begin
        setup_random(4000);
        cons.ready_pct = r % 2 ? 70 : 100;
        for (int i = 0; i < 150; i++) begin
          send($urandom_range(64, 4000), i % 13 == 0);
          while (mac.txq.size() > 4) @(api.tick);
        end
        api.rst_hold = $urandom_range(1, 6);
        api.wait_cycles(10);
      end
      setup_random(4000);
      for (int i = 0; i < 100; i++) send($urandom_range(64, 4000));
      drain();
    endtask

    // reset with a commit pending, then a commit in the first cycles after
    task test_reset_commit();
      bus_t q[$];
      byte unsigned d[];
      pss_axil_req w;
      pss_axil_req c;
      pss_axil_req r;
      int release_cyc;
      setup_random(9600);
      api.inject_only = 1;
      make_frame(d, 9600);
      script_frame(q, d, 1, 1);
      foreach (q[i]) api.inject_q.push_back(q[i]);
      api.wait_cycles(5);
      program_sig(2, rand_sig(9600));
      api.reg_wr(REG_COMMIT, 32'h1);
      api.wait_cycles(3);
      if (model.commit == null) api.error("commit not pending");
      api.rst_hold = 3;
      api.wait_cycles(3);
      release_cyc = api.cyc + 1;
      w = api.post_write(REG_SIG + 12'(64 * 2), 32'h5a5a_5a5a, release_cyc);
      r = api.post_read(REG_STATUS, release_cyc);
      api.wait_done(w);
      api.wait_done(r);
      if (w.resp !== RESP_OKAY) api.error("table write refused after reset");
      if (w.acc != release_cyc + 1)
        api.error("write in the first cycle after reset not taken next");
      if (r.data !== 32'h0) api.error($sformatf("STATUS %08h after reset", r.data));
      c = api.post_write(REG_COMMIT, 32'h1);
      api.wait_done(c);
      if (c.resp !== RESP_OKAY) api.error("commit refused after reset");
      api.inject_q.delete();
      api.inject_only = 0;
      setup_random(1500);
      for (int i = 0; i < 200; i++) send($urandom_range(64, 1500));
      drain();
    endtask

    // a frame and host accesses in the first cycle after reset, the tail of a frame from
    // before the reset discarded in the same cycle
    task test_reset_first();
      for (int r = 0; r < 8; r++) begin
        bus_t q[$];
        bus_t b;
        byte unsigned d[];
        byte unsigned tail[];
        pss_axil_req w;
        pss_axil_req rd;
        int hold = r % 4 + 1;
        int nseg = r % 3 + 1;
        setup_random(500);
        api.inject_only = 1;
        make_frame(tail, 640);
        script_frame(q, tail, 1, 1);
        for (int i = 0; i < 3 + hold; i++) api.inject_q.push_back(q[i]);
        wait_inject();
        api.rst_hold = hold;
        api.wait_cycles(hold);

        // handles are taken in the last reset cycle, since reset drops every handle
        make_frame(d, 64 * nseg);
        b = idle_bus();
        if (r % 2) begin
          put_seg(b, 0, tail, 3 + hold, 0, 0, 0);
          put_seg(b, 1 + r % 3, d, 0, 1, nseg == 1, handles.alloc());
        end else put_seg(b, r % 4, d, 0, 1, nseg == 1, handles.alloc());
        api.inject_q.push_back(b);
        for (int s = 1; s < nseg; s++) begin
          b = idle_bus();
          put_seg(b, 0, d, s, 0, s == nseg - 1, 0);
          api.inject_q.push_back(b);
        end
        b = idle_bus();
        stray_seg(b, 2);
        api.inject_q.push_back(b);
        w  = api.post_write(r % 2 ? REG_IRQ_ENABLE : REG_SIG + 12'(64 * r), 32'h1f, api.cyc + 1);
        rd = api.post_read(r % 2 ? REG_ID : REG_STATUS, api.cyc + 1);
        api.wait_done(w);
        api.wait_done(rd);
        if (w.resp !== RESP_OKAY) api.error("write in the first cycle after reset refused");
        wait_inject();
        api.inject_only = 0;
        api.wait_cycles(30);
      end
      setup_random(500);
      for (int i = 0; i < 50; i++) send($urandom_range(64, 500));
      drain();
    endtask

    // standard payloads, expectations from the dissector

    function int nibble(byte c);
      if (c >= "0" && c <= "9") return int'(c) - int'("0");
      if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
      if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
      return -1;
    endfunction

    function bit hex_bytes(string hex, ref byte unsigned out[]);
      if (hex.len() % 2 != 0) return 0;
      out = new[hex.len() / 2];
      foreach (out[i]) begin
        int hi = nibble(hex[2*i]);
        int lo = nibble(hex[2*i+1]);
        if (hi < 0 || lo < 0) return 0;
        out[i] = 8'(16 * hi + lo);
      end
      return 1;
    endfunction

    // fields split by hand, because $sscanf returns -1 on a line with fewer fields than
    // conversions
    function void split(string line, ref string tok[$]);
      int start = -1;
      tok.delete();
      for (int i = 0; i <= line.len(); i++) begin
        bit space = i == line.len() || line[i] == " " || line[i] == "\t" || line[i] == "\n" ||
            line[i] == "\r";
        if (!space && start < 0) start = i;
        if (space && start >= 0) begin
          tok.push_back(line.substr(start, i - 1));
          start = -1;
        end
      end
    endfunction

    task test_std_payloads();
      string path;
      int fd;
      string line;
      int nframes = 0;
      logic [31:0] expect_match[int];
      pss_exp got[$];
      int checked = 0;
      if (!$value$plusargs("STD_FILE=%s", path)) begin
        api.error("no +STD_FILE given");
        return;
      end
      fd = $fopen(path, "r");
      if (fd == 0) begin
        api.error($sformatf("cannot open %s", path));
        return;
      end
      model.log_results = 1;
      while ($fgets(
          line, fd
      ) > 0) begin
        string tok[$];
        string kind;
        string a1;
        string a2;
        string a3;
        string a4;
        string a5;
        string a6;
        string a7;
        int n;
        split(line, tok);
        n = tok.size();
        if (n == 0) continue;
        while (tok.size() < 8) tok.push_back("");
        kind = tok[0];
        a1   = tok[1];
        a2   = tok[2];
        a3   = tok[3];
        a4   = tok[4];
        a5   = tok[5];
        a6   = tok[6];
        a7   = tok[7];
        if (kind == "sig") begin
          pss_sigdef d = new();
          byte unsigned v[];
          byte unsigned m[];
          int idx = a1.atoi();
          if (n != 8 || !hex_bytes(
                  a6, v
              ) || !hex_bytes(
                  a7, m
              ) || v.size() != 16 || m.size() != 16 || idx < 0 || idx >= SIG_COUNT) begin
            api.error($sformatf("bad sig line: %s", line));
            continue;
          end
          d.len = a2.atoi();
          d.nocase = a3.atoi() != 0;
          d.win_start = a4.atoi();
          d.win_end = a5.atoi();
          for (int s = 0; s < SIG_BYTES; s++) begin
            d.value[s] = v[s];
            d.mask[s]  = m[s];
          end
          program_sig(idx, d);
        end else if (kind == "frame") begin
          pss_txframe f = new();
          if (n != 3 || !hex_bytes(a2, f.data) || f.data.size() == 0) begin
            api.error($sformatf("bad frame line %0d", nframes));
            continue;
          end
          f.fixed_handle = 1;
          f.handle = HANDLE_W'(a1.atohex());
          if (nframes == 0) begin
            api.commit_now();
            scan_on();
          end
          mac.push(f);
          nframes++;
          while (mac.txq.size() > 8) @(api.tick);
        end else if (kind == "expect") begin
          if (n != 3) api.error($sformatf("bad expect line: %s", line));
          else expect_match[a1.atoi()] = a2.atohex();
        end
      end
      $fclose(fd);
      drain();
      while (model.done_results.size() > 0) got.push_back(model.done_results.pop_front());
      foreach (expect_match[i]) begin
        if (i >= got.size()) begin
          api.error($sformatf("no result for frame %0d", i));
          continue;
        end
        checked++;
        if (got[i].res.match !== expect_match[i])
          api.error(
              $sformatf(
              "frame %0d match %08h, dissector expects %08h", i, got[i].res.match, expect_match[i]
              ));
      end
      $display("std_payloads: %0d frames, %0d results, %0d checked against the dissector", nframes,
               got.size(), checked);
      if (nframes == 0 || checked == 0) api.error("no standard payload checked");
    endtask

    task run_test(string name);
      case (name)
        "smoke": test_smoke();
        "random": test_random();
        "target_64b": test_target_64b();
        "target_mix": test_target_mix();
        "target_commit": test_target_commit();
        "ps1_five": test_ps1_five();
        "ps2_epoch": test_ps2_epoch();
        "ps3_timeout": test_ps3_timeout();
        "ps4_window": test_ps4_window();
        "slverr": test_slverr();
        "scan_enable": test_scan_enable();
        "nocase": test_nocase();
        "stats_irq": test_stats_irq();
        "backpressure": test_backpressure();
        "bus_rules": test_bus_rules();
        "burst4": test_burst4();
        "reset_mid": test_reset_mid();
        "reset_commit": test_reset_commit();
        "reset_first": test_reset_first();
        "std_payloads": test_std_payloads();
        default: api.error($sformatf("unknown test %s", name));
      endcase
    endtask

  endclass

endpackage
