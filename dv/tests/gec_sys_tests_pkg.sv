// lint cannot follow class members or narrow uses of int arguments,
// and the package holds a class named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */
package gec_sys_tests_pkg;
  import gec_pkg::*;
  import gec_env_pkg::*;
  import gec_tb_pkg::*;
  import gec_tests_pkg::*;

  localparam int CLEAR_SLACK = 6;

  class gec_sys_tests extends gec_tests;
    gec_meter   meter;
    gec_txframe pool      [$];
    gec_txframe pool_short[$];

    function new(gec_api host_api, gec_mac mac_model, gec_consumer consumer, gec_handles allocator,
                 gec_meter port_meter);
      super.new(host_api, mac_model, consumer, allocator);
      meter = port_meter;
    endfunction

    function string std_dir();
      string dir;
      if (!$value$plusargs("STD_DIR=%s", dir)) dir = "build/tb/std";
      return dir;
    endfunction

    function int plusarg_int(string name, int fallback);
      int v;
      if ($value$plusargs({name, "=%d"}, v)) return v;
      return fallback;
    endfunction

    function int nibble(byte c);
      if (c >= "0" && c <= "9") return int'(c) - int'("0");
      if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
      if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
      return -1;
    endfunction

    // standard frames into the pool, unsent
    task read_frames_file(string path);
      int fd = $fopen(path, "r");
      string line;
      pool.delete();
      if (fd == 0) begin
        api.error($sformatf("cannot open %s", path));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        string hex;
        gec_txframe f;
        if ($sscanf(line, "%s", hex) != 1 || hex.len() < 2) continue;
        f = new();
        f.data = new[hex.len() / 2];
        foreach (f.data[i]) begin
          int hi = nibble(hex[2*i]);
          int lo = nibble(hex[2*i+1]);
          if (hi < 0 || lo < 0) api.error("bad frame byte");
          f.data[i] = 8'(16 * hi + lo);
        end
        pool.push_back(f);
      end
      $fclose(fd);
      if (pool.size() == 0) api.error($sformatf("no frames in %s", path));
    endtask

    // ethernet, optional tags, an mpls stack and a pseudowire control word or ipv4 and udp,
    // in 64 bytes; three tags and seven labels make ten layers
    function gec_txframe mpls_frame(int tags, int labels, bit ip);
      gec_txframe f = new();
      int pos = 12;
      f.data = new[64];
      foreach (f.data[i]) f.data[i] = 8'($urandom());
      f.data[0] = 8'h02;
      if (tags == 2) begin
        put16(f.data, pos, 'h88a8);
        put16(f.data, pos + 2, $urandom_range(1, 4000));
        pos += 4;
      end
      if (tags >= 1) begin
        put16(f.data, pos, 'h8100);
        put16(f.data, pos + 2, $urandom_range(1, 4000));
        pos += 4;
      end
      put16(f.data, pos, 'h8847);
      pos += 2;
      for (int l = 0; l < labels; l++) begin
        int label = int'($urandom_range(16, 'hfffff));
        put8(f.data, pos, label >> 12);
        put8(f.data, pos + 1, label >> 4);
        put8(f.data, pos + 2, ((label & 'hf) << 4) | (l == labels - 1 ? 1 : 0));
        put8(f.data, pos + 3, $urandom_range(1, 255));
        pos += 4;
      end
      if (ip) begin
        put8(f.data, pos, 'h45);
        put8(f.data, pos + 9, 17);
        put16(f.data, pos + 22, $urandom_range(1, 65535));
      end else begin
        put16(f.data, pos, 0);
      end
      return f;
    endfunction

    function gec_txframe resized(gec_txframe src, int len);
      gec_txframe f = new();
      f.data = new[len];
      foreach (f.data[i]) f.data[i] = i < src.data.size() ? src.data[i] : 8'($urandom());
      return f;
    endfunction

    // standard stacks cut or padded to 64 bytes, and mpls stacks up to ten layers
    task build_pool64();
      read_frames_file({std_dir(), "/std.frames"});
      pool_short.delete();
      foreach (pool[i]) begin
        gec_txframe f = new();
        f.data = new[64];
        foreach (f.data[j]) f.data[j] = j < pool[i].data.size() ? pool[i].data[j] : 8'd0;
        pool_short.push_back(f);
      end
      for (int tags = 0; tags <= 2; tags++)
        for (int labels = 1; labels <= 7; labels++)
          for (int rep = 0; rep < 4; rep++) begin
            bit ip = (rep % 2 != 0) && 14 + 4 * tags + 4 * labels + 28 <= 64;
            pool_short.push_back(mpls_frame(tags, labels, ip));
          end
    endtask

    task report_target(string name, longint frames);
      longint lost = frames - meter.frames;
      $display(
          "%s: frames %0d, descriptors %0d, classified %0d, unclassified %0d, latency %0d to %0d cycles, %0.3f frames a cycle, up to %0d layers (%0d frames with ten)",
          name, frames, meter.frames, meter.classified, meter.unclassified, meter.lat_min,
          meter.lat_max, meter.rate(), meter.layers_max, meter.layer_hist[10]);
      if (meter.frames != frames)
        api.error($sformatf("%0d descriptors for %0d frames", meter.frames, frames));
      if (meter.classified != frames || meter.unclassified != 0)
        api.error($sformatf("%0d frames unclassified", meter.unclassified + lost));
      if (meter.lat_min != LATENCY || meter.lat_max != LATENCY)
        api.error($sformatf(
                  "latency %0d to %0d, expected %0d", meter.lat_min, meter.lat_max, LATENCY));
    endtask

    // 64-byte frames at 400GbE
    task test_target_64b();
      int n = plusarg_int("FRAMES", 200000);
      model.log_rules = 0;
      load_prog_file({std_dir(), "/std.prog"});
      build_pool64();
      mac.pace = 1;
      cons.ready_pct = 100;
      meter.first_sop = -1;
      meter.sops = 0;
      for (int i = 0; i < n; i++) begin
        mac.send(pool_short[$urandom_range(pool_short.size()-1)].data);
        while (mac.txq.size() > 16) @(api.tick);
      end
      drain();
      report_target("target_64b", longint'(n));
    endtask

    // 64 to 1,518-byte frames at 400GbE
    task test_target_mix();
      int n = plusarg_int("FRAMES", 200000);
      load_prog_file({std_dir(), "/std.prog"});
      read_frames_file({std_dir(), "/std.frames"});
      mac.pace = 1;
      cons.ready_pct = 100;
      meter.first_sop = -1;
      meter.sops = 0;
      for (int i = 0; i < n; i++) begin
        gec_txframe f = resized(pool[$urandom_range(pool.size()-1)], $urandom_range(64, 1518));
        mac.send(f.data);
        while (mac.txq.size() > 16) @(api.tick);
      end
      drain();
      report_target("target_mix", longint'(n));
    endtask

    // counter target at full size: four layers of four one-byte fields fill the sixteen
    // containers, criterion j of each bank matches the low five bits equal to j, and each rule
    // pairs one criterion of an even bank with one of the next bank, so every rule is hit by
    // about one frame in 1,024
    bit                    traffic_stop;
    bit                    traffic_mix;
    logic [CMD_DATA_W-1:0] staged;
    bit                    staged_known [CMD_DATA_WORDS];

    function ucode_t spread_ucode(int layer, int order);
      ucode_t u = ucode_const(4, layer, layer == 3);
      for (int f = 0; f < FIELD_NUM; f++) u.fields[f] = field(4 * layer + (f + order) % 4, f, 1);
      return u;
    endfunction

    function logic [CMD_DATA_W-1:0] spread_rule(int r, int partner);
      int group = r / 32;
      return rule_entry({32 * (2 * group) + r % 32, 32 * (2 * group + 1) + partner});
    endfunction

    // only the data words that differ from the last ones written
    task stage_changed(int table_id, logic [CMD_DATA_W-1:0] v);
      for (int i = 0; i < table_words(table_id); i++) begin
        if (staged_known[i] && staged[32*i+:32] === v[32*i+:32]) continue;
        api.reg_wr(REG_DATA + 12'(4 * i), v[32*i+:32]);
        staged[32*i+:32] = v[32*i+:32];
        staged_known[i]  = 1;
      end
    endtask

    // a write staged while the previous command is still in flight
    task quick_write(int table_id, int addr, logic [CMD_DATA_W-1:0] v, inout bit pending);
      stage_changed(table_id, v);
      if (pending) api.wait_not_busy();
      api.cmd_issue(table_id, O_WRITE, addr);
      pending = 1;
    endtask

    task settle(inout bit pending);
      if (pending) api.wait_not_busy();
      pending = 0;
    endtask

    task load_spread_program();
      bit pending = 0;
      foreach (staged_known[i]) staged_known[i] = 0;
      for (int layer = 0; layer < 4; layer++)
        quick_write(T_UCODE, layer, CMD_DATA_W'(spread_ucode(layer, 0)), pending);
      for (int k = 0; k < 3; k++) quick_write(T_JUMP, k, jump_entry(k, 0, 'hff, 0, k + 1), pending);
      quick_write(T_START, 0, '0, pending);
      for (int c = 0; c < CRIT_MAX; c++) quick_write(T_CRIT, c, crit_entry(c % 32, 'h1f), pending);
      for (int r = 0; r < RULE_MAX; r++) begin
        quick_write(T_RULE, r, spread_rule(r, (7 * (r % 32) + r / 32) % 32), pending);
        quick_write(T_ACTION, r, rand_action(), pending);
      end
      quick_write(T_DEFAULT, 0, CMD_DATA_W'({$urandom(), $urandom()}), pending);
      settle(pending);
    endtask

    task spread_traffic();
      while (!traffic_stop) begin
        int len = traffic_mix ? int'($urandom_range(64, 1518)) : 64;
        byte unsigned d[] = new[len];
        foreach (d[i]) d[i] = i < 64 ? 8'($urandom()) : 8'(i);
        mac.send(d);
        while (mac.txq.size() > 4) @(api.tick);
      end
    endtask

    task random_traffic();
      while (!traffic_stop) begin
        send_random_frame(rand_len());
        while (mac.txq.size() > 4) @(api.tick);
      end
    endtask

    // one write of the spread program's kind, which keeps most rules reachable
    task spread_write(inout bit pending);
      int pick = int'($urandom_range(99));
      int tbl;
      int addr;
      logic [CMD_DATA_W-1:0] v;
      if (pick < 30) begin
        tbl  = T_RULE;
        addr = int'($urandom_range(RULE_MAX - 1));
        v    = spread_rule(addr, int'($urandom_range(31)));
        if ($urandom_range(9) == 0) v[RULE_W-1] = 1'b0;
      end else if (pick < 50) begin
        crit_t c;
        tbl = T_CRIT;
        addr = int'($urandom_range(CRIT_MAX - 1));
        c.valid = $urandom_range(9) != 0;
        c.mask = 32'h1f;
        c.value = 32'($urandom_range(1) != 0 ? addr % 32 : $urandom_range(31));
        v = CMD_DATA_W'(c);
      end else if (pick < 65) begin
        tbl  = T_ACTION;
        addr = int'($urandom_range(RULE_MAX - 1));
        v    = rand_action();
      end else if (pick < 75) begin
        tbl  = T_UCODE;
        addr = int'($urandom_range(UC_MAX - 1));
        v    = addr < 4 ? CMD_DATA_W'(spread_ucode(addr, $urandom_range(3))) : rand_ucode();
      end else if (pick < 85) begin
        tbl  = T_JUMP;
        addr = int'($urandom_range(JT_MAX - 1));
        v    = addr < 3 ? jump_entry(addr, $urandom(), 'hff, 0, addr + 1) : rand_jump();
      end else if (pick < 95) begin
        tbl  = T_DEFAULT;
        addr = 0;
        v    = CMD_DATA_W'({$urandom(), $urandom()});
      end else begin
        tbl  = T_START;
        addr = 0;
        v    = '0;
      end
      quick_write(tbl, addr, v, pending);
    endtask

    // one random write, any table
    task random_write(inout bit pending);
      int pick = int'($urandom_range(6));
      case (pick)
        0: quick_write(T_UCODE, $urandom_range(model.uc_num - 1), rand_ucode(), pending);
        1: quick_write(T_JUMP, $urandom_range(model.jt_num - 1), rand_jump(), pending);
        2: quick_write(T_START, 0, CMD_DATA_W'($urandom_range(model.uc_num - 1)), pending);
        3: quick_write(T_CRIT, rand_crit_idx(), rand_crit(), pending);
        4: quick_write(T_RULE, $urandom_range(model.rule_num - 1), rand_rule(), pending);
        5: quick_write(T_ACTION, $urandom_range(model.rule_num - 1), rand_action(), pending);
        default: quick_write(T_DEFAULT, 0, CMD_DATA_W'({$urandom(), $urandom()}), pending);
      endcase
    endtask

    // per-rule counters after table writes of every kind under traffic at line rate
    task test_target_counters();
      int n = plusarg_int("WRITES", 10000);
      bit spread = model.rule_num == RULE_MAX && model.crit_per_bank == CRIT_PER_BANK_MAX;
      string kind = spread ? "both" : "random";
      int writes = 0;
      int cnt_writes = 0;
      int reads = 0;
      int clears = 0;
      int table_reads = 0;
      int matched = 0;
      bit pending = 0;
      void'($value$plusargs("TRAFFIC=%s", kind));
      if (spread) load_spread_program();
      else load_random_program();
      foreach (staged_known[i]) staged_known[i] = 0;
      traffic_stop = 0;
      traffic_mix  = kind == "mix";
      fork
        if (spread) spread_traffic();
        else random_traffic();
        begin
          while (writes < n) begin
            int r = int'($urandom_range(99));
            if (kind == "both") traffic_mix = writes >= n / 2;
            if (r < 12) begin
              // counters often, so reads and clears meet the traffic
              int rule = int'($urandom_range(model.rule_num - 1));
              int op = int'($urandom_range(2));
              logic [CMD_DATA_W-1:0] v;
              if (op == O_WRITE) begin
                logic [CMD_DATA_W-1:0] cnt = '0;
                cnt[127:0] = {32'($urandom()), 32'($urandom()), 32'd0, 32'($urandom_range(1000))};
                quick_write(T_COUNTER, rule, cnt, pending);
                writes++;
                cnt_writes++;
              end else begin
                settle(pending);
                api.tbl_read(T_COUNTER, rule, op, v);
                if (op == O_READ) reads++;
                else clears++;
              end
            end else if (r < 20) begin
              int tbl = int'($urandom_range(T_DEFAULT));
              settle(pending);
              api.tbl_check(tbl, tbl == T_START || tbl == T_DEFAULT ? 0 : int'($urandom_range(
                            model.table_size(tbl) - 1)));
              table_reads++;
            end else begin
              if (spread) spread_write(pending);
              else random_write(pending);
              writes++;
            end
          end
          settle(pending);
          traffic_stop = 1;
        end
      join
      wait_mac_drained();
      api.wait_cycles(200);
      for (int rule = 0; rule < model.rule_num; rule++) begin
        int errors_before = api.errors;
        api.cnt_read(rule, 0);
        if (api.errors == errors_before) matched++;
      end
      $display(
          "target_counters: %s traffic, %0d table writes (%0d to counters), %0d counter reads, %0d read-and-clears, %0d other table reads, %0d frames released, %0d with a rule",
          kind, writes, cnt_writes, reads, clears, table_reads, model.frames_released,
          model.frames_rule);
      $display("target_counters: rules hit %0d of %0d, counters matched %0d of %0d",
               model.rule_seen.size(), model.rule_num, matched, model.rule_num);
      if (spread && model.rule_seen.size() < RULE_MAX * 3 / 4)
        api.error($sformatf("only %0d rules hit", model.rule_seen.size()));
    endtask

    // statistics and interrupts
    task check_irq(string where);
      logic [31:0] st;
      logic [31:0] en;
      api.wait_cycles(MODEL_LAG + 4);
      api.reg_read(REG_IRQ_STATUS, st);
      api.reg_read(REG_IRQ_ENABLE, en);
      if (st !== 32'(model.irq_status))
        api.error($sformatf("%s: IRQ_STATUS %b, expected %b", where, st, model.irq_status));
      if (en !== 32'(model.irq_enable))
        api.error($sformatf("%s: IRQ_ENABLE %b, expected %b", where, en, model.irq_enable));
      if (api.irq !== |(model.irq_status & model.irq_enable))
        api.error($sformatf(
                  "%s: o_irq %b with status %b enable %b",
                  where,
                  api.irq,
                  model.irq_status,
                  model.irq_enable
                  ));
    endtask

    task clear_irq(logic [31:0] bits, string where);
      api.reg_wr(REG_IRQ_STATUS, bits);
      check_irq(where);
    endtask

    task check_all_stats(string where);
      int errors_prior = api.errors;
      api.wait_cycles(MODEL_LAG + 4);
      api.check_stats();
      if (api.errors != errors_prior) $display("statistics differ after %s", where);
    endtask

    // one segment of a scripted frame: ipv4 ethertype in the first
    function void put_seg(ref bus_t b, input int k, input bit sop, input bit eop, input bit err,
                          input int empty = 0);
      b.valid[k] = 1;
      b.sop[k]   = sop;
      b.eop[k]   = eop;
      b.err[k]   = eop && err;
      b.data[k]  = {16{$urandom()}};
      if (sop) begin
        b.data[k][12*8+:16] = 16'h0008;
        b.data[k][14*8+:8] = 8'h45;
        b.handle[k] = handles.alloc();
      end
      if (eop) b.empty[k] = EMPTY_W'(empty);
    endfunction

    // a frame of one cycle
    function void script_frame(ref bus_t q[$], input int segs, input bit eop, input bit err);
      bus_t b = '0;
      for (int k = 0; k < segs; k++) put_seg(b, k, k == 0, eop && k == segs - 1, err, 7 * k);
      q.push_back(b);
    endfunction

    // sop inside an open frame, in the same cycle and in the next one
    function void script_bus_error(ref bus_t q[$]);
      bus_t b = '0;
      put_seg(b, 0, 1, 0, 0);
      put_seg(b, 1, 0, 0, 0);
      put_seg(b, 2, 0, 0, 0);
      put_seg(b, 3, 1, 1, 0, 5);
      q.push_back(b);
      b = '0;
      put_seg(b, 0, 1, 0, 0);
      put_seg(b, 1, 0, 0, 0);
      q.push_back(b);
      b = '0;
      put_seg(b, 0, 1, 1, 1, 20);
      put_seg(b, 1, 1, 0, 0);
      q.push_back(b);
      b = '0;
      put_seg(b, 0, 1, 1, 0, 3);
      q.push_back(b);
    endfunction

    function void script_stray(ref bus_t q[$], input int segs);
      for (int s = 0; s < segs; s++) begin
        bus_t b = '0;
        for (int k = 0; k < SEG_NUM; k++) begin
          b.valid[k] = 1'($urandom_range(1));
          b.eop[k]   = $urandom_range(3) == 0;
          b.data[k]  = {16{$urandom()}};
        end
        if (b.valid == '0) b.valid[0] = 1;
        q.push_back(b);
      end
    endfunction

    task run_script(bus_t q[$]);
      while (mac.busy()) @(api.tick);
      api.inject_q = q;
      while (api.inject_q.size() > 0) @(api.tick);
    endtask

    task test_stats_irq();
      logic [31:0] v;
      logic [1:0] resp;
      bus_t q[$];
      load_basic_program();
      check_irq("program load");
      api.reg_wr(REG_IRQ_ENABLE, 32'h7f);
      check_irq("all enabled");
      api.reg_wr(REG_IRQ_ENABLE, 32'h0);
      check_irq("none enabled");
      api.reg_wr(REG_IRQ_ENABLE, 32'(1 << IRQ_CMD_DONE));
      check_irq("cmd done enabled");
      clear_irq(32'h0, "write of zeros");
      clear_irq(32'(1 << IRQ_CMD_DONE), "cmd done cleared");
      api.reg_wr(REG_IRQ_ENABLE, 32'h7f);

      // refused command
      api.cmd_issue(T_RULE, O_READ_CLEAR, 0, RESP_SLVERR);
      check_irq("refused command");
      clear_irq(32'h7f, "all cleared");

      // mac errors
      for (int i = 0; i < 40; i++) begin
        byte unsigned d[];
        make_frame(d, $urandom_range(1) != 0 ? 64 : $urandom_range(65, 700), 1'($urandom_range(1)),
                   17, 53);
        mac.send(d, $urandom_range(2) == 0);
      end
      drain();
      check_all_stats("mac errors");
      check_irq("mac errors");

      // sop inside a frame, then segments outside any frame
      q.delete();
      script_bus_error(q);
      run_script(q);
      drain();
      check_all_stats("bus error");
      check_irq("bus error");
      clear_irq(32'(1 << IRQ_BUS_ERROR), "bus error cleared");
      q.delete();
      script_stray(q, 6);
      run_script(q);
      drain();
      check_all_stats("discard");
      check_irq("discard");
      clear_irq(32'(1 << IRQ_DISCARD) | 32'(1 << IRQ_CMD_DONE), "discard cleared");

      // demoted and lost under a long stall, bypassed in an unpaced burst
      fork
        for (int i = 0; i < 2000; i++) begin
          send_frame(64, 1'($urandom_range(1)), 17, 53);
          while (mac.txq.size() > 8) @(api.tick);
        end
        begin
          api.wait_cycles(100);
          cons.stall_left = stall_cycles(REC_QUEUE_CAP) + 100;
        end
      join
      drain();
      check_all_stats("stall");
      check_irq("stall");
      if (model.irq_status[IRQ_LOST] !== 1'b1 || model.irq_status[IRQ_DEMOTED] !== 1'b1)
        api.error("stall did not demote and lose frames");
      clear_irq(32'(1 << IRQ_LOST), "lost cleared");
      clear_irq(32'(1 << IRQ_DEMOTED), "demoted cleared");
      mac.pace = 0;
      for (int i = 0; i < 200; i++) send_frame(64, 0, 17, 53);
      drain();
      mac.pace = 1;
      check_all_stats("burst");
      check_irq("burst");
      if (model.irq_status[IRQ_BYPASS] !== 1'b1) api.error("burst did not bypass frames");

      // clear with an event pending in the same write, then partial enables
      api.reg_wr(REG_IRQ_ENABLE, 32'(1 << IRQ_BYPASS));
      check_irq("bypass enabled");
      api.reg_write(REG_IRQ_ENABLE, 32'hffff_ff00, resp, 4'b1110);
      check_irq("enable upper bytes only");
      clear_irq(32'hffff_ffff, "all cleared");
      api.reg_wr(REG_IRQ_ENABLE, 32'h7f);

      // statistics clear in mid-traffic: each statistic must hold the events from a cycle near
      // the write on, because the events reach the statistics at unit-specific delays
      for (int rep = 0; rep < 6; rep++) begin
        logic [STAT_W-1:0] snap[STAT_NUM][CLEAR_SLACK*2+1];
        logic [STAT_W-1:0] got;
        logic [31:0] lo;
        logic [31:0] hi;
        fork
          for (int i = 0; i < 300; i++) begin
            byte unsigned d[];
            make_frame(d, ($urandom_range(3) == 0) ? $urandom_range(20, 63) : 64, 1'($urandom_range(
                       1)), $urandom_range(1) != 0 ? 17 : 6, $urandom_range(1) != 0 ? 53 : 80);
            mac.send(d, $urandom_range(9) == 0);
            while (mac.txq.size() > 8) @(api.tick);
          end
          begin
            int at;
            api.wait_cycles($urandom_range(30, 150));
            if (rep >= 4) cons.stall_left = 50 + 30 * rep;
            api.reg_wr(REG_CTRL, 32'h1);
            api.wait_cycles(MODEL_LAG + CLEAR_SLACK + 4);
            at = model.last_clear_cyc;
            for (int k = 0; k < STAT_NUM; k++)
            for (int d = -CLEAR_SLACK; d <= CLEAR_SLACK; d++)
            snap[k][d+CLEAR_SLACK] = model.total_ring[(at+d-1)%256][k];
          end
        join
        drain();
        api.wait_cycles(MODEL_LAG + 4);
        for (int k = 0; k < STAT_NUM; k++) begin
          logic [STAT_W-1:0] total = model.stats_cleared[k] + model.stats[k];
          int first = 99;
          int last = -99;
          api.reg_read(REG_STAT + 12'(8 * k), lo);
          api.reg_read(REG_STAT + 12'(8 * k + 4), hi);
          got = {hi, lo};
          for (int d = -CLEAR_SLACK; d <= CLEAR_SLACK; d++)
          if (got == total - snap[k][d+CLEAR_SLACK]) begin
            if (d < first) first = d;
            last = d;
          end
          if (first == 99)
            api.error($sformatf(
                      "STAT[%0d] %0d after a clear in traffic, expected %0d to %0d",
                      k,
                      got,
                      total - snap[k][2*CLEAR_SLACK],
                      total - snap[k][0]
                      ));
          else if (rep == 0)
            $display(
                "STAT[%0d] after a clear in traffic: counts from %0d to %0d cycles after the write",
                k,
                first,
                last
            );
        end
        api.reg_wr(REG_CTRL, 32'h1);
        check_all_stats("idle clear");
      end
      for (int i = 0; i < 300; i++)
        send_frame($urandom_range(64, 400), 1'($urandom_range(1)), 17, $urandom_range(1
                   ) != 0 ? 53 : 80);
      drain();
      check_all_stats("traffic after clear");
      check_irq("end");
    endtask

    // reset and the first cycle after it
    task reset_with(int cycles);
      api.mac_gate_reset = 1;
      api.rst_hold = cycles;
      while (api.rst_n) @(api.tick);
      mac.flush();
      mac.wire_end = 0;
    endtask

    task test_reset_first();
      logic [31:0] v;
      logic [ 1:0] resp;
      meter.keep = 1;
      load_basic_program();
      for (int rep = 0; rep < 4; rep++) begin
        bus_t q [$];
        int   h;
        for (int i = 0; i < 100; i++) send_frame(64, 1'($urandom_range(1)), 17, 53);
        api.wait_cycles($urandom_range(10, 60));
        reset_with(3 + rep);

        // queued while in reset, driven in the first cycle after it
        script_frame(q, 1, 1, 0);
        h = int'(q[0].handle[0]);
        api.inject_q = q;
        case (rep)
          0: begin
            api.reg_write(REG_IRQ_ENABLE, 32'h55, resp);
            if (resp !== RESP_OKAY) api.error("first-cycle write refused");
            api.reg_read(REG_IRQ_ENABLE, v);
            if (v !== 32'h55) api.error($sformatf("IRQ_ENABLE %h after first-cycle write", v));
          end
          1: begin
            api.reg_read(REG_ID, v);
            if (v !== ID_VALUE) api.error($sformatf("ID %h in the first cycle", v));
          end
          2: begin
            api.reg_write(REG_DATA, 32'h3, resp);
            if (resp !== RESP_OKAY) api.error("first-cycle DATA write refused");
            api.cmd_issue(T_START, O_WRITE, 0);
            api.wait_not_busy();
            api.tbl_check(T_START, 0);
          end
          default: begin
            api.cmd_issue(T_START, O_READ, 0);
            api.wait_not_busy();
          end
        endcase
        api.mac_gate_reset = 0;
        drain();
        if (!meter.kept.exists(h)) api.error("no descriptor for the first-cycle frame");
        else if (meter.kept[h].seq !== '0 || meter.kept[h].length !== len_t'(64))
          api.error($sformatf(
                    "first-cycle frame: seq %0d length %0d", meter.kept[h].seq, meter.kept[h].length
                    ));
        load_basic_program();
        check_all_stats("reset");
      end
      api.reg_read(REG_STATUS, v);
      if (v[0] !== 1'b0) api.error("BUSY after reset");
    endtask

    // reset while a command is in flight, at every point of its path
    task test_reset_cmd();
      logic [ 1:0] resp;
      logic [31:0] v;
      for (int rep = 0; rep < 12; rep++) begin
        int tbl;
        load_basic_program();
        for (int i = 0; i < 60; i++) send_frame(64, 1'($urandom_range(1)), 17, 53);
        api.wait_cycles(20);
        tbl = int'($urandom_range(T_COUNTER));
        api.stage(tbl, rule_entry({0, 64}));
        fork
          api.reg_write(REG_CMD, cmd_word(tbl, tbl == T_COUNTER ? O_READ_CLEAR : O_WRITE, 0), resp);
          begin
            api.wait_cycles(2 + 5 * rep);
            reset_with(2);
          end
        join
        api.mac_gate_reset = 0;
        api.wait_cycles(2);
        api.reg_read(REG_STATUS, v);
        if (v[0] !== 1'b0) api.error($sformatf("BUSY after reset, table %0d", tbl));
        drain();
        // every table empty again
        api.tbl_check(tbl, 0);
        api.tbl_check(T_RULE, 0);
        for (int i = 0; i < 20; i++) send_frame(64, 0, 17, 53);
        drain();
        check_all_stats("reset in a command");
      end
    endtask

    // reset while the consumer holds the stream
    task test_reset_bp();
      for (int rep = 0; rep < 4; rep++) begin
        load_basic_program();
        fork
          for (int i = 0; i < 600; i++) begin
            send_frame(64, 1'($urandom_range(1)), 17, 53);
            while (mac.txq.size() > 8) @(api.tick);
          end
          begin
            api.wait_cycles(100);
            cons.stall_left = 40 + 40 * rep;
            api.wait_cycles(20 + 30 * rep);
            reset_with(2 + rep);
            api.mac_gate_reset = 0;
          end
        join
        drain();
        load_basic_program();
        for (int i = 0; i < 100; i++) send_frame(64, 1'($urandom_range(1)), 17, 53);
        drain();
        check_all_stats("reset under backpressure");
        for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
      end
    endtask

    // a mac that stalls inside the first 256 bytes of a frame
    task test_capture_late();
      load_basic_program();
      for (int rep = 0; rep < 20; rep++) begin
        bus_t q[$];
        bus_t b = '0;
        int segs = int'($urandom_range(2, 8));
        int gap = int'($urandom_range(2, 4));
        put_seg(b, 0, 1, 0, 0);
        q.push_back(b);
        repeat (gap) q.push_back('0);
        for (int k = 1; k < segs; k++) begin
          b = '0;
          put_seg(b, 0, 0, k == segs - 1, 0, 4);
          q.push_back(b);
        end
        run_script(q);
        send_frame(64, 0, 17, 53);
        wait_mac_drained();
        api.wait_cycles($urandom_range(5));
      end
      drain();
      check_all_stats("late capture");
    endtask

    // five frames with one ready time: a frame opened in segment 3 is closed by the sop in
    // segment 0 of the next cycle, which carries four single-segment frames. a cycle of four
    // that is not the last of its block may leave segment 3 open, which repeats the case
    function void script_five(ref bus_t q[$], input int gap_max, inout int frames, inout int fives);
      bus_t b = '0;
      int   lead = int'($urandom_range(3));
      int   fours = int'($urandom_range(3));
      for (int k = 0; k < lead; k++)
      put_seg(b, k, 1, 1, 1'($urandom_range(15) == 0), $urandom_range(22));
      put_seg(b, SEG_NUM - 1, 1, 0, 0);
      q.push_back(b);
      frames += lead + 1;
      for (int c = 0; c <= fours; c++) begin
        bit open = c < fours && $urandom_range(1) != 0;
        if (q[$].valid[SEG_NUM-1] && !q[$].eop[SEG_NUM-1]) fives++;
        b = '0;
        for (int k = 0; k < SEG_NUM; k++) begin
          bit eop = !(open && k == SEG_NUM - 1);
          put_seg(b, k, 1, eop, 1'($urandom_range(15) == 0), $urandom_range(22));
        end
        q.push_back(b);
        frames += SEG_NUM;
      end
      repeat ($urandom_range(gap_max)) q.push_back('0);
    endfunction

    task five_blocks(int blocks, int gap_max);
      bus_t q[$];
      int frames = 0;
      int fives = 0;
      for (int i = 0; i < blocks; i++) script_five(q, gap_max, frames, fives);
      run_script(q);
      $display("ready_five: %0d blocks, %0d frames, %0d cycles with five ready frames", blocks,
               frames, fives);
    endtask

    task test_ready_five();
      load_basic_program();
      meter.log_lat = 1;

      // ready consumer
      five_blocks(150, 6);
      five_blocks(100, 1);
      drain();
      check_all_stats("ready consumer");
      $display("ready_five: ready consumer, latency %0d to %0d", meter.lat_min, meter.lat_max);
      if (meter.lat_max > LATENCY + 1)
        api.error($sformatf("latency %0d with a ready consumer", meter.lat_max));
      meter.log_lat  = 0;

      // random backpressure, then stalls that reach demotion but not loss
      cons.ready_pct = 60;
      five_blocks(200, 6);
      drain();
      cons.ready_pct = 100;
      fork
        five_blocks(300, 4);
        begin
          for (int rep = 0; rep < 8; rep++) begin
            api.wait_cycles($urandom_range(20, 120));
            cons.stall_left = int'($urandom_range(10, 160));
          end
        end
      join
      drain();
      check_all_stats("backpressure");
      if (model.stats[STAT_DEMOTED] == 0) api.error("the stalls demoted no frame");
      if (model.frames_lost != 0) api.error($sformatf("%0d frames lost", model.frames_lost));
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // deep header queue, unpaced bursts past the age limit
    task test_age_limit();
      load_basic_program();
      mac.pace = 0;
      for (int burst = 0; burst < 12; burst++) begin
        int n = int'($urandom_range(60, 240));
        for (int i = 0; i < n; i++)
        send_frame(($urandom_range(3) == 0) ? $urandom_range(42, 64) : 64, 1'($urandom_range(1)),
                   ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1) != 0) ? 53 : 80);
        wait_mac_drained();
        api.wait_cycles($urandom_range(40));
      end
      drain();
      $display("age limit: %0d frames bypassed at the age limit, %0d for a full queue",
               model.stats[STAT_BYPASS_AGE], model.stats[STAT_BYPASS_QFULL]);
      if (model.stats[STAT_BYPASS_AGE] == 0) api.error("no frame reached the age limit");
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // consumer stalls at 64-byte line rate
    task traffic_64();
      while (!traffic_stop) begin
        send_frame(64, 1'($urandom_range(1)), ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1
                   ) != 0) ? 53 : 80);
        while (mac.txq.size() > 8) @(api.tick);
      end
    endtask

    task stall_for(int cycles);
      cons.stall_left = cycles;
      while (cons.stall_left > 0) @(api.tick);
    endtask

    function logic [STAT_W-1:0] stat_now(int k);
      return model.stats_cleared[k] + model.stats[k];
    endfunction

    task test_stall_edge();
      int stall[2];
      int peak[2];
      int demote_from[2];
      int demote_to[2];
      logic [STAT_W-1:0] demoted[2];
      stall[0] = stall_cycles(REC_QUEUE_CAP - 8);
      stall[1] = stall_cycles(REC_QUEUE_CAP - 4);
      load_basic_program();
      traffic_stop = 0;
      fork
        traffic_64();
        begin
          for (int rep = 0; rep < 2; rep++) begin
            logic [STAT_W-1:0] demoted_before;
            logic [STAT_W-1:0] demoted_seen;
            int stall_at;
            api.wait_cycles(300 + 37 * rep);
            demoted_before = stat_now(STAT_DEMOTED);
            demoted_seen = demoted_before;
            model.recq_peak = 0;
            cons.stall_left = stall[rep];
            stall_at = api.cyc + 1;
            demote_from[rep] = -1;

            // first and last demotion, seen through the model's lag
            for (int c = 0; c < stall[rep] + 700; c++) begin
              @(api.tick);
              if (stat_now(STAT_DEMOTED) != demoted_seen) begin
                if (demote_from[rep] < 0) demote_from[rep] = api.cyc - MODEL_LAG - stall_at;
                demote_to[rep] = api.cyc - MODEL_LAG - stall_at - stall[rep];
                demoted_seen   = stat_now(STAT_DEMOTED);
              end
            end
            peak[rep] = model.recq_peak;
            demoted[rep] = demoted_seen - demoted_before;
          end
          traffic_stop = 1;
        end
      join
      drain();
      for (int rep = 0; rep < 2; rep++) begin
        $display(
            "stall_edge: stall %0d cycles, record queue peak %0d of %0d, %0d lost, %0d demoted from about %0d cycles after the stall began to about %0d after it ended",
            stall[rep], peak[rep], REC_QUEUE_CAP, model.frames_lost, demoted[rep],
            demote_from[rep], demote_to[rep]);
        if (peak[rep] < REC_QUEUE_CAP - 16)
          api.error($sformatf("record queue peak %0d, not near the bound", peak[rep]));
        if (demoted[rep] == 0) api.error("the stall demoted no frame");
      end
      if (model.frames_lost != 0) api.error($sformatf("%0d frames lost", model.frames_lost));
      if (model.descs_seen != model.frames_released)
        api.error($sformatf(
                  "%0d descriptors for %0d frames", model.descs_seen, model.frames_released));
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    task test_stall_loss();
      int stall[2];
      logic [31:0] lo;
      logic [31:0] hi;
      logic [31:0] irq_status;
      logic [STAT_W-1:0] lost_stat;
      int missing;
      int lost[2];
      // two cycles past the longest stall of stall_edge, then well past the bound
      stall[0] = stall_cycles(REC_QUEUE_CAP - 4) + 2;
      stall[1] = stall_cycles(REC_QUEUE_CAP) + 160;
      handles.hold_lost = 1;
      load_basic_program();
      traffic_stop = 0;
      fork
        traffic_64();
        begin
          for (int rep = 0; rep < 2; rep++) begin
            int lost_before;
            api.wait_cycles(300 + 23 * rep);
            lost_before = model.frames_lost;
            stall_for(stall[rep]);
            api.wait_cycles(800);
            lost[rep] = model.frames_lost - lost_before;
          end
          traffic_stop = 1;
        end
      join
      drain();
      api.wait_cycles(MODEL_LAG + 4);
      missing = handles.settle_lost();
      api.reg_read(REG_STAT + 12'(8 * STAT_LOST), lo);
      api.reg_read(REG_STAT + 12'(8 * STAT_LOST + 4), hi);
      lost_stat = {hi, lo};
      api.reg_read(REG_IRQ_STATUS, irq_status);
      for (int rep = 0; rep < 2; rep++) begin
        $display("stall_loss: stall %0d cycles, %0d frames lost", stall[rep], lost[rep]);
        if (lost[rep] == 0)
          api.error($sformatf("the stall of %0d cycles lost no frame", stall[rep]));
      end
      $display(
          "stall_loss: handles %0d allocated, %0d back in descriptors, %0d missing from the stream, STAT_LOST %0d, IRQ_LOST %b",
          handles.allocated, handles.by_desc, missing, lost_stat, irq_status[IRQ_LOST]);
      if (lost_stat != STAT_W'(missing))
        api.error($sformatf("STAT_LOST %0d, %0d handles missing", lost_stat, missing));
      if (missing != model.frames_lost)
        api.error($sformatf("%0d handles missing, model lost %0d", missing, model.frames_lost));
      if (irq_status[IRQ_LOST] !== 1'b1) api.error("IRQ_STATUS.LOST not set");
      if (handles.allocated != handles.by_desc + handles.lost)
        api.error($sformatf(
                  "%0d handles allocated, %0d returned and %0d lost",
                  handles.allocated,
                  handles.by_desc,
                  handles.lost
                  ));
      check_irq("stall loss");
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // default action writes and a counter read-and-clear inside long stalls
    task test_stall_cmd();
      logic [ACTION_W-1:0] dflt_old[$];
      logic [ACTION_W-1:0] dflt_cur = 64'h3fff_ffff_dead_beef;
      int done_cyc[$];
      int stall_end[$];
      load_basic_program();
      meter.log_taken = 1;
      traffic_stop = 0;
      fork
        traffic_64();
        begin
          for (int rep = 0; rep < 2; rep++) begin
            int stall = stall_cycles(REC_QUEUE_CAP - 8);
            int stall_at;
            if (rep == 1) stall = stall_cycles(REC_QUEUE_CAP) + 150;
            api.wait_cycles(300 + 41 * rep);
            cons.stall_left = stall;
            stall_at = api.cyc;
            api.wait_cycles(40 + 40 * rep);
            for (int k = 0; k < 2; k++) begin
              logic [ACTION_W-1:0] v = {$urandom(), $urandom()};
              dflt_old.push_back(dflt_cur);
              api.tbl_write(T_DEFAULT, 0, CMD_DATA_W'(v));
              dflt_cur = v;
              done_cyc.push_back(api.cyc);
              stall_end.push_back(stall_at + stall);
              if (cons.stall_left == 0) api.error("default action write completed after the stall");
              api.cnt_read(k == 1 ? 3 : 1, 1);
              if (cons.stall_left == 0)
                api.error("counter read-and-clear completed after the stall");
            end
            api.tbl_check(T_DEFAULT, 0);
            while (cons.stall_left > 0) @(api.tick);
            api.wait_cycles(800);
          end
          traffic_stop = 1;
        end
      join
      drain();
      // descriptors taken after each write that still carry the default it replaced
      foreach (dflt_old[i]) begin
        int held = 0;
        foreach (meter.taken_desc[j])
        if (meter.taken_cyc[j] > done_cyc[i] && meter.taken_desc[j].action == dflt_old[i]) held++;
        $display(
            "stall_cmd: default write %0d done %0d cycles before the stall ended, %0d held frames taken later with the default it replaced",
            i, stall_end[i] - done_cyc[i], held);
        if (held == 0) api.error($sformatf("default write %0d reached no held frame", i));
      end
      meter.log_taken = 0;
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // short stalls, then back to t + 72
    int stall_low [$];
    int stall_back[$];

    // tready low in cycles from to from + cycles - 1
    function void stall_at(int from, int cycles);
      for (int c = from; c < from + cycles; c++) cons.low_at[c] = 1;
      stall_low.push_back(from);
      stall_back.push_back(from + cycles);
    endfunction

    // every frame released 10 or more cycles after tready returns, and shown before the next
    // stall begins, is shown at t + 72
    task check_recovered(string name);
      int checked = 0;
      int late = 0;
      int lat_lo = 1 << 30;
      int lat_hi = 0;
      int held_hi = 0;
      foreach (meter.lat_ready[i]) begin
        int t = meter.lat_ready[i];
        int lat = meter.lat_shown[i] - t;
        int back = -1;
        int next_low = 1 << 30;
        foreach (stall_back[j])
        if (stall_back[j] <= t + RELEASE_AT && stall_back[j] > back) back = stall_back[j];
        foreach (stall_low[j])
        if (stall_low[j] >= back && stall_low[j] < next_low) next_low = stall_low[j];
        if (lat > held_hi) held_hi = lat;
        if (back < 0 || t + RELEASE_AT < back + 10 || t + LATENCY > next_low) continue;
        checked++;
        if (lat < lat_lo) lat_lo = lat;
        if (lat > lat_hi) lat_hi = lat;
        if (lat != LATENCY) begin
          late++;
          if (late <= 10)
            api.error($sformatf(
                      "%s: frame of t %0d released %0d cycles after tready returned, shown at t + %0d",
                      name,
                      t,
                      t + RELEASE_AT - back,
                      lat
                      ));
        end
      end
      $display(
          "stall_short: %s, %0d stalls, %0d frames released 10 or more cycles after tready returned, latency %0d to %0d, longest latency of any frame %0d",
          name, stall_back.size(), checked, lat_lo, lat_hi, held_hi);
      if (checked == 0) api.error($sformatf("%s: no frame released after a stall", name));
      if (held_hi <= LATENCY) api.error($sformatf("%s: the stalls delayed no frame", name));
    endtask

    task test_stall_short();
      load_basic_program();
      meter.log_lat = 1;
      stall_low.delete();
      stall_back.delete();

      // four cycles of stall at 64-byte line rate, the first on the stream near frame 200
      mac.pace = 1;
      traffic_stop = 0;
      fork
        traffic_64();
        begin
          for (int rep = 0; rep < 6; rep++) begin
            while (mac.sent < 200 + 450 * rep + int'($urandom_range(7))) @(api.tick);
            stall_at(api.cyc + LATENCY, 4);
          end
          api.wait_cycles(400);
          traffic_stop = 1;
        end
      join
      drain();
      check_recovered("line rate");

      // one-cycle stalls on bursts of four frames a cycle, up to eight cycles long, with gaps
      // that let the backlog drain
      stall_low.delete();
      stall_back.delete();
      meter.lat_ready.delete();
      meter.lat_shown.delete();
      mac.pace = 0;
      for (int burst = 0; burst < 120; burst++) begin
        int len = int'($urandom_range(1, 8));
        int first = api.cyc + 1;
        int at = int'($urandom_range(len - 1));
        for (int i = 0; i < SEG_NUM * len; i++)
        send_frame(64, 1'($urandom_range(1)), ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1
                   ) != 0) ? 53 : 80);
        stall_at(first + LATENCY + at, 1);
        if (at + 2 < len && $urandom_range(1) != 0)
          stall_at(first + LATENCY + int'($urandom_range(at + 2, len - 1)), 1);
        api.wait_cycles(len + int'($urandom_range(3, 12)));
      end
      drain();
      check_recovered("bursts");
      meter.log_lat = 0;
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // from the return of tready, beats of four until fewer than four records remain
    function void check_drain(int back);
      int full = 0;
      int phase = 0;
      int stray = 0;
      int after = 0;
      foreach (meter.beat_cyc[j]) begin
        if (meter.beat_cyc[j] < back) continue;
        if (!meter.beat_ready[j]) begin
          api.error($sformatf("tready low in cycle %0d of the drain", meter.beat_cyc[j]));
          break;
        end
        after += meter.beat_slots[j];
        if (phase == 0 && meter.beat_slots[j] == DESC_SLOTS) full++;
        else if (phase == 0) phase = meter.beat_slots[j] > 0 ? 1 : 2;
        else if (meter.beat_slots[j] > 0) stray++;
      end
      $display(
          "stall_beat: %0d descriptors after tready returned, %0d beats of four in a row, then %0d",
          after, full, after - DESC_SLOTS * full);
      if (full != after / DESC_SLOTS || stray != 0)
        api.error($sformatf(
                  "drain of %0d descriptors took %0d beats of four in a row and %0d more beats",
                  after,
                  full,
                  stray
                  ));
      if (after < REC_QUEUE_CAP) api.error($sformatf("only %0d descriptors drained", after));
    endfunction

    // full stall at four frames a cycle until the record store is full, one beat taken (or two,
    // two cycles apart or in a row), stall again, then drain
    task test_stall_beat();
      int stall = REC_QUEUE_CAP / SEG_NUM + 40;
      int second[3] = '{0, 2, 1};
      int total;
      int lost_dut[$];
      bit seen[int];
      int i;
      string ranges = "";
      load_basic_program();
      meter.log_taken = 1;
      mac.pace = 0;
      for (int rep = 0; rep < 3; rep++) begin
        int beat;
        int back;
        string how;
        meter.log_beats = 1;
        meter.beat_cyc.delete();
        meter.beat_slots.delete();
        meter.beat_ready.delete();
        traffic_stop = 0;
        fork
          traffic_64();
          begin
            api.wait_cycles(150);
            model.recq_peak = 0;
            stall_at(api.cyc + 1, stall);
            beat = api.cyc + 1 + stall;
            if (second[rep] > 1) stall_at(beat + 1, second[rep] - 1);
            back = beat + second[rep] + 41;
            stall_at(back - 40, 40);
            while (api.cyc < back) @(api.tick);
            traffic_stop = 1;
          end
        join
        drain();
        how = second[rep] == 0 ? "one beat taken" : second[rep] == 1 ? "two beats taken in a row" :
            "two beats taken two cycles apart";
        $display("stall_beat: stall %0d cycles, record store peak %0d of %0d, %s", stall,
                 model.recq_peak, REC_QUEUE_CAP, how);
        if (model.recq_peak != REC_QUEUE_CAP) api.error("the stall did not fill the record store");
        check_drain(back);
        meter.log_beats = 0;
      end

      // lost sequence numbers, from the stream and from the model
      foreach (meter.taken_desc[j]) seen[int'(meter.taken_desc[j].seq)] = 1;
      total = model.next_seq;
      for (int s = 0; s < total; s++) if (!seen.exists(s % (1 << SEQ_W))) lost_dut.push_back(s);
      i = 0;
      while (i < model.lost_seqs.size()) begin
        int j = i;
        while (j + 1 < model.lost_seqs.size() && model.lost_seqs[j+1] == model.lost_seqs[j] + 1) begin
          j++;
        end
        ranges = {ranges, $sformatf(" %0d-%0d", model.lost_seqs[i], model.lost_seqs[j])};
        i = j + 1;
      end
      $display("stall_beat: %0d of %0d frames lost, model lost seq%s", lost_dut.size(), total,
               ranges);
      if (model.lost_seqs.size() == 0) api.error("the model lost no frame");
      if (lost_dut.size() != model.lost_seqs.size())
        api.error($sformatf(
                  "%0d sequence numbers missing from the stream, model lost %0d",
                  lost_dut.size(),
                  model.lost_seqs.size()
                  ));
      foreach (lost_dut[j])
        if (j < model.lost_seqs.size() && lost_dut[j] != model.lost_seqs[j]) begin
          api.error($sformatf(
                    "lost seq %0d missing from the stream where the model lost seq %0d",
                    lost_dut[j],
                    model.lost_seqs[j]
                    ));
          break;
        end
      meter.log_taken = 0;
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // reset while a filled record store drains to a ready consumer
    task test_reset_drain();
      int into[6] = '{2, 15, 40, 70, 100, 130};
      load_basic_program();
      meter.log_lat   = 1;
      meter.log_beats = 1;
      for (int rep = 0; rep < 6; rep++) begin
        int stall = 300;
        int back;
        int first_cyc;
        int frame_t;
        int held;
        int shown = -1;
        int normal = 0;
        int slow = 0;
        int delay = (rep % 2 != 0) ? 9 + 5 * rep : 0;
        int count = 1 + rep % SEG_NUM;
        bus_t q[$];
        bus_t b;
        q.delete();
        b = '0;
        meter.lat_ready.delete();
        meter.lat_shown.delete();
        meter.beat_cyc.delete();
        meter.beat_slots.delete();
        meter.beat_ready.delete();
        mac.pace = 1;
        traffic_stop = 0;
        fork
          traffic_64();
          begin
            api.wait_cycles(150);
            stall_at(api.cyc + 1, stall);
            back = api.cyc + 1 + stall;
            while (api.cyc < back + into[rep]) @(api.tick);
            traffic_stop = 1;
          end
        join
        reset_with(1 + rep % 4);

        // frames in the first cycle after reset, or some cycles later
        repeat (delay) q.push_back('0);
        for (int k = 0; k < count; k++) put_seg(b, k, 1, 1, 0);
        q.push_back(b);
        api.inject_q = q;
        fork
          begin
            api.wait_cycles(MODEL_LAG - 1);
            held = model.recq.size();
          end
          begin
            logic [31:0] v;
            logic [ 1:0] resp;
            case (rep % 3)
              0: begin
                api.reg_read(REG_ID, v);
                if (v !== ID_VALUE) api.error($sformatf("ID %h in the first cycle after reset", v));
              end
              1: begin
                api.reg_write(REG_IRQ_ENABLE, 32'h55, resp);
                if (resp !== RESP_OKAY) api.error("first-cycle write refused");
                api.reg_read(REG_IRQ_ENABLE, v);
                if (v !== 32'h55) api.error($sformatf("IRQ_ENABLE %h after first-cycle write", v));
              end
              default: begin
                api.reg_write(REG_DATA, 32'h3, resp);
                if (resp !== RESP_OKAY) api.error("first-cycle DATA write refused");
                api.cmd_issue(T_START, O_WRITE, 0);
                api.wait_not_busy();
                api.tbl_check(T_START, 0);
              end
            endcase
          end
          begin
            while (!api.rst_n) @(api.tick);
            first_cyc = api.cyc;
          end
        join
        api.mac_gate_reset = 0;

        // line rate again with the program reloaded under traffic
        traffic_stop = 0;
        fork
          begin
            while (api.inject_q.size() > 0) @(api.tick);
            traffic_64();
          end
          begin
            load_basic_program();
            api.wait_cycles(200);
            traffic_stop = 1;
          end
        join
        drain();
        check_all_stats("reset in a drain");

        frame_t = first_cyc + delay;
        foreach (meter.beat_cyc[j])
        if (meter.beat_cyc[j] >= first_cyc && meter.beat_slots[j] > 0) begin
          shown = meter.beat_cyc[j];
          break;
        end
        foreach (meter.lat_ready[j]) begin
          if (meter.lat_ready[j] < first_cyc) continue;
          if (meter.lat_shown[j] - meter.lat_ready[j] == LATENCY) normal++;
          else slow++;
        end
        $display(
            "reset_drain: reset of %0d cycles %0d cycles into the drain, about %0d records held, first frame %0d cycles after reset, first o_axis_tvalid at t + %0d, %0d later frames at t + %0d, %0d not",
            1 + rep % 4, into[rep], held, delay, shown - frame_t, normal, LATENCY, slow);
        if (held < 64) api.error($sformatf("only %0d records held at reset", held));
        if (shown != frame_t + LATENCY)
          api.error($sformatf(
                    "first o_axis_tvalid after reset in cycle %0d, expected %0d (t + %0d)",
                    shown,
                    frame_t + LATENCY,
                    LATENCY
                    ));
        if (slow != 0)
          api.error($sformatf("%0d frames after reset not shown at t + %0d", slow, LATENCY));
        if (normal < 100) api.error($sformatf("only %0d frames after reset", normal));
      end
      meter.log_lat   = 0;
      meter.log_beats = 0;
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    task run_test(string name);
      case (name)
        "stall_edge": test_stall_edge();
        "stall_loss": test_stall_loss();
        "stall_cmd": test_stall_cmd();
        "stall_short": test_stall_short();
        "stall_beat": test_stall_beat();
        "reset_drain": test_reset_drain();
        "target_64b": test_target_64b();
        "target_mix": test_target_mix();
        "target_counters": test_target_counters();
        "stats_irq": test_stats_irq();
        "reset_first": test_reset_first();
        "reset_cmd": test_reset_cmd();
        "reset_bp": test_reset_bp();
        "age_limit": test_age_limit();
        "capture_late": test_capture_late();
        "ready_five": test_ready_five();
        default: super.run_test(name);
      endcase
    endtask

  endclass

endpackage
