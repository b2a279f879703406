// lint cannot follow class members or narrow uses of int arguments,
// and the package holds a class named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off DECLFILENAME */
package gec_tests_pkg;
  import gec_pkg::*;
  import gec_env_pkg::*;
  import gec_tb_pkg::*;

  class gec_tests;
    gec_api      api;
    gec_model    model;
    gec_mac      mac;
    gec_consumer cons;
    gec_handles  handles;

    function new(gec_api host_api, gec_mac mac_model, gec_consumer consumer, gec_handles allocator);
      api = host_api;
      model = host_api.model;
      mac = mac_model;
      cons = consumer;
      handles = allocator;
    endfunction

    // run until the model holds nothing
    task drain(int limit = 20000);
      int n = 0;
      while (mac.busy()) @(api.tick);
      api.wait_cycles(MODEL_LAG + 2);
      while (n < limit) begin
        @(api.tick);
        n++;
        if (!mac.busy() && model.frames.size() == 0 && model.recq.size() == 0 &&
            !model.out_valid && model.ptoks.size() == 0 && model.rtoks.size() == 0)
          break;
      end
      if (n >= limit) api.error("drain timed out");
      api.wait_cycles(MODEL_LAG + 4);
    endtask

    // table entry builders
    function logic [CMD_DATA_W-1:0] jump_entry(int state, int value, int state_mask, int value_mask,
                                               int next);
      jump_t j = '0;
      j.valid = 1;
      j.key   = {state[7:0], value[15:0]};
      j.mask  = {state_mask[7:0], value_mask[15:0]};
      j.next  = uc_idx_t'(next);
      return CMD_DATA_W'(j);
    endfunction

    function field_t field(int cont, int off, int size);
      field_t f;
      f.en   = 1;
      f.cont = CONT_IDX_W'(cont);
      f.off  = VIEW_OFF_W'(off);
      f.size = 2'(size - 1);
      return f;
    endfunction

    function ucode_t ucode_const(int len, int state, bit last);
      ucode_t u = '0;
      u.valid = 1;
      u.len_bias = 8'(len);
      u.state = 8'(state);
      u.last = last;
      return u;
    endfunction

    function ucode_t with_key(ucode_t u, int off_hi, int mask_hi, int off_lo, int mask_lo);
      u.key_off_hi  = VIEW_OFF_W'(off_hi);
      u.key_mask_hi = 8'(mask_hi);
      u.key_off_lo  = VIEW_OFF_W'(off_lo);
      u.key_mask_lo = 8'(mask_lo);
      return u;
    endfunction

    function ucode_t with_len(ucode_t u, int off, int mask, int shift, int scale, int bias);
      u.len_off   = VIEW_OFF_W'(off);
      u.len_mask  = 8'(mask);
      u.len_shift = 3'(shift);
      u.len_scale = 4'(scale);
      u.len_bias  = 8'(bias);
      return u;
    endfunction

    function logic [CMD_DATA_W-1:0] crit_entry(int value, int mask);
      crit_t c;
      c.valid = 1;
      c.value = value;
      c.mask  = mask;
      return CMD_DATA_W'(c);
    endfunction

    function logic [CMD_DATA_W-1:0] rule_entry(int bits[$], int zero_bits[$] = {});
      rule_t r = '0;
      r.valid = 1;
      foreach (bits[i]) begin
        r.mask[bits[i]]  = 1;
        r.value[bits[i]] = 1;
      end
      foreach (zero_bits[i]) r.mask[zero_bits[i]] = 1;
      return CMD_DATA_W'(r);
    endfunction

    function logic [CMD_DATA_W-1:0] action_entry(logic [63:0] a);
      return CMD_DATA_W'({1'b1, a});
    endfunction

    // frame builders
    function void put8(ref byte unsigned d[], input int off, input int v);
      if (off < d.size()) d[off] = 8'(v);
    endfunction

    function void put16(ref byte unsigned d[], input int off, input int v);
      put8(d, off, v >> 8);
      put8(d, off + 1, v);
    endfunction

    function void fill_random(ref byte unsigned d[]);
      foreach (d[i]) d[i] = 8'($urandom());
    endfunction

    // Ethernet, IPv4 or IPv6, UDP or TCP
    function void make_frame(ref byte unsigned d[], input int len, input bit v6, input int proto,
                             input int dport);
      int l3;
      d = new[len];
      fill_random(d);
      put16(d, 12, v6 ? 'h86dd : 'h0800);
      if (v6) begin
        put8(d, 14, 'h60);
        put8(d, 20, proto);
        l3 = 14 + 40;
      end else begin
        put8(d, 14, 'h45);
        put8(d, 23, proto);
        l3 = 14 + 20;
      end
      put16(d, l3 + 2, dport);
      if (proto == 6) put8(d, l3 + 12, 'h50);
    endfunction

    task send_frame(int len, bit v6, int proto, int dport);
      byte unsigned d[];
      make_frame(d, len, v6, proto, dport);
      mac.send(d);
    endtask

    // Ethernet, IPv4 (ihl), IPv6, UDP, TCP, IPv6 fragment
    task load_basic_program();
      ucode_t u;
      u = with_key(ucode_const(14, 1, 0), 12, 'hff, 13, 'hff);
      u.fields[0] = field(0, 12, 2);
      u.fields[1] = field(1, 0, 4);
      api.tbl_write(T_UCODE, 0, CMD_DATA_W'(u));
      u = with_len(with_key(ucode_const(0, 2, 0), 0, 0, 9, 'hff), 0, 'h0f, 0, 4, 0);
      u.fields[0] = field(2, 9, 1);
      u.fields[1] = field(3, 12, 4);
      u.fields[2] = field(4, 16, 4);
      api.tbl_write(T_UCODE, 1, CMD_DATA_W'(u));
      u = with_key(ucode_const(40, 2, 0), 0, 0, 6, 'hff);
      u.fields[0] = field(2, 6, 1);
      u.fields[1] = field(3, 8, 4);
      api.tbl_write(T_UCODE, 2, CMD_DATA_W'(u));
      u = ucode_const(8, 3, 1);
      u.fields[0] = field(5, 0, 2);
      u.fields[1] = field(6, 2, 2);
      api.tbl_write(T_UCODE, 3, CMD_DATA_W'(u));
      u = with_len(ucode_const(0, 3, 1), 12, 'hf0, 4, 4, 0);
      u.fields[0] = field(5, 0, 2);
      u.fields[1] = field(6, 2, 2);
      api.tbl_write(T_UCODE, 4, CMD_DATA_W'(u));
      u = with_key(ucode_const(8, 2, 0), 0, 0, 0, 'hff);
      u.fields[0] = field(7, 0, 4);
      api.tbl_write(T_UCODE, 5, CMD_DATA_W'(u));
      api.tbl_write(T_JUMP, 0, jump_entry(1, 'h0800, 'hff, 'hffff, 1));
      api.tbl_write(T_JUMP, 1, jump_entry(1, 'h86dd, 'hff, 'hffff, 2));
      api.tbl_write(T_JUMP, 2, jump_entry(2, 17, 'hff, 'hffff, 3));
      api.tbl_write(T_JUMP, 3, jump_entry(2, 6, 'hff, 'hffff, 4));
      api.tbl_write(T_JUMP, 4, jump_entry(2, 44, 'hff, 'hffff, 5));
      api.tbl_write(T_START, 0, '0);

      // ethertype, ip protocol, udp port 53
      api.tbl_write(T_CRIT, 0, crit_entry('h0800, 'hffff));
      api.tbl_write(T_CRIT, 1, crit_entry('h86dd, 'hffff));
      api.tbl_write(T_CRIT, 64, crit_entry(17, 'hff));
      api.tbl_write(T_CRIT, 65, crit_entry(6, 'hff));
      api.tbl_write(T_CRIT, 192, crit_entry(53, 'hffff));
      api.tbl_write(T_RULE, 0, rule_entry({0, 64, 192}));
      api.tbl_write(T_RULE, 1, rule_entry({0, 64}));
      api.tbl_write(T_RULE, 2, rule_entry({0, 65}));
      api.tbl_write(T_RULE, 3, rule_entry({1}));
      api.tbl_write(T_ACTION, 0, action_entry(64'h0000_0100_0000_0001));
      api.tbl_write(T_ACTION, 1, action_entry(64'h0000_0200_0000_0002));
      api.tbl_write(T_ACTION, 2, action_entry(64'h0000_0300_0000_0004));
      api.tbl_write(T_DEFAULT, 0, CMD_DATA_W'(64'h3fff_ffff_dead_beef));
    endtask

    // random programs that no dissector knows
    function byte unsigned rand_byte();
      int r = int'($urandom_range(99));
      if (r < 60) return 8'($urandom_range(7));
      if (r < 75) return 8'($urandom_range(63));
      return 8'($urandom());
    endfunction

    function logic [CMD_DATA_W-1:0] rand_ucode();
      ucode_t u = '0;
      u.valid = $urandom_range(99) < 92;
      u.state = 8'($urandom_range(3));
      u.last = $urandom_range(99) < 10;
      u.key_off_lo = VIEW_OFF_W'($urandom_range(31));
      u.key_mask_lo = ($urandom_range(1) != 0) ? 'h07 : 'h03;
      if ($urandom_range(3) == 0) begin
        u.key_off_hi  = VIEW_OFF_W'($urandom_range(31));
        u.key_mask_hi = 'h01;
      end
      if ($urandom_range(1) != 0) begin
        u.len_off   = VIEW_OFF_W'($urandom_range(31));
        u.len_mask  = 8'($urandom());
        u.len_shift = 3'($urandom_range(3));
        u.len_scale = 4'($urandom_range(8));
        u.len_bias  = 8'($urandom_range(12));
      end else begin
        u.len_bias = 8'($urandom_range(99) < 3 ? 0 : 4 * $urandom_range(1, 12));
      end
      for (int f = 0; f < FIELD_NUM; f++) begin
        if ($urandom_range(99) < 60) begin
          u.fields[f].en   = 1;
          u.fields[f].cont = CONT_IDX_W'($urandom_range(CONT_NUM - 1));
          u.fields[f].size = 2'($urandom_range(3));
          u.fields[f].off  = VIEW_OFF_W'($urandom_range(60));
        end
      end
      return CMD_DATA_W'(u);
    endfunction

    function logic [CMD_DATA_W-1:0] rand_jump();
      jump_t j = '0;
      j.valid = $urandom_range(99) < 90;
      j.key   = {8'($urandom_range(3)), 8'($urandom_range(1)), 8'($urandom_range(7))};
      j.mask  = {8'hff, 8'($urandom_range(1)), 8'h07};
      if ($urandom_range(7) == 0) j.mask = {8'h03, 16'h0003};
      j.next = uc_idx_t'($urandom_range(model.uc_num - 1));
      return CMD_DATA_W'(j);
    endfunction

    function logic [CMD_DATA_W-1:0] rand_crit();
      crit_t c = '0;
      int sh = 8 * int'($urandom_range(3));
      c.valid = $urandom_range(99) < 85;
      c.mask  = 32'(3) << sh;
      if ($urandom_range(3) == 0) c.mask = 32'h0000_0007;
      c.value = 32'($urandom()) & c.mask;
      return CMD_DATA_W'(c);
    endfunction

    function int rand_crit_idx();
      return 32 * int'($urandom_range(CONT_NUM - 1)) +
          int'($urandom_range(model.crit_per_bank - 1));
    endfunction

    function logic [CMD_DATA_W-1:0] rand_rule();
      rule_t r = '0;
      int n = int'($urandom_range(1, 3));
      r.valid = $urandom_range(99) < 90;
      for (int i = 0; i < n; i++) begin
        int b = rand_crit_idx();
        r.mask[b]  = 1;
        r.value[b] = $urandom_range(3) != 0;
      end
      return CMD_DATA_W'(r);
    endfunction

    function logic [CMD_DATA_W-1:0] rand_action();
      logic [64:0] a = {1'($urandom_range(99) < 75), 32'($urandom()), 32'($urandom())};
      return CMD_DATA_W'(a);
    endfunction

    task load_random_program();
      for (int i = 0; i < model.uc_num; i++) api.tbl_write(T_UCODE, i, rand_ucode());
      for (int i = 0; i < model.jt_num; i++) api.tbl_write(T_JUMP, i, rand_jump());
      for (int b = 0; b < CONT_NUM; b++)
        for (int j = 0; j < model.crit_per_bank; j++)
          api.tbl_write(T_CRIT, 32 * b + j, rand_crit());
      for (int i = 0; i < model.rule_num; i++) api.tbl_write(T_RULE, i, rand_rule());
      for (int i = 0; i < model.rule_num; i++) api.tbl_write(T_ACTION, i, rand_action());
      api.tbl_write(T_DEFAULT, 0, CMD_DATA_W'({$urandom(), $urandom()}));
      api.tbl_write(T_START, 0, CMD_DATA_W'($urandom_range(model.uc_num - 1)));
    endtask

    function int rand_len();
      int r = int'($urandom_range(99));
      if (r < 40) return 64;
      if (r < 55) return int'($urandom_range(1, 63));
      if (r < 80) return int'($urandom_range(65, 300));
      return int'($urandom_range(301, 1518));
    endfunction

    task send_random_frame(int len);
      byte unsigned d[] = new[len];
      foreach (d[i]) d[i] = rand_byte();
      mac.send(d, $urandom_range(99) < 2);
    endtask

    // one random table write or read, any table
    task random_table_access();
      int r = int'($urandom_range(99));
      int op = $urandom_range(99) < 70 ? O_WRITE : O_READ;
      int tbl;
      int addr;
      logic [CMD_DATA_W-1:0] v;
      if (r < 15) begin
        tbl = T_UCODE;
        addr = $urandom_range(model.uc_num - 1);
        v = rand_ucode();
      end else if (r < 30) begin
        tbl = T_JUMP;
        addr = $urandom_range(model.jt_num - 1);
        v = rand_jump();
      end else if (r < 33) begin
        tbl = T_START;
        addr = 0;
        v = CMD_DATA_W'($urandom_range(model.uc_num - 1));
      end else if (r < 48) begin
        tbl = T_CRIT;
        addr = rand_crit_idx();
        v = rand_crit();
      end else if (r < 63) begin
        tbl = T_RULE;
        addr = $urandom_range(model.rule_num - 1);
        v = rand_rule();
      end else if (r < 75) begin
        tbl = T_ACTION;
        addr = $urandom_range(model.rule_num - 1);
        v = rand_action();
      end else if (r < 83) begin
        tbl = T_DEFAULT;
        addr = 0;
        v = CMD_DATA_W'({$urandom(), $urandom()});
      end else begin
        tbl = T_COUNTER;
        addr = $urandom_range(model.rule_num - 1);
        v = CMD_DATA_W'({32'($urandom()), 32'($urandom()), 32'd0, 32'($urandom_range(1000))});
        if (op == O_READ && $urandom_range(1) != 0) op = O_READ_CLEAR;
      end
      if (op == O_WRITE) api.tbl_write(tbl, addr, v);
      else api.tbl_read(tbl, addr, op, v);
    endtask

    // full stall, in cycles, that fills the given number of record slots at 64-byte line rate
    function int stall_cycles(int records);
      return int'(longint'(records) * (64 + WIRE_OVERHEAD) / LINE_BYTES_PER_CYCLE);
    endfunction

    task wait_mac_drained();
      while (mac.busy()) @(api.tick);
    endtask

    task check_all_counters();
      for (int r = 0; r < model.rule_num; r++) api.cnt_read(r, 0);
    endtask

    // tests
    task test_smoke();
      load_basic_program();
      send_frame(64, 0, 17, 53);
      api.wait_cycles(100);
      send_frame(64, 0, 17, 80);
      send_frame(64, 0, 6, 80);
      send_frame(64, 1, 17, 53);
      send_frame(78, 1, 6, 443);
      begin
        byte unsigned d[];
        make_frame(d, 64, 0, 17, 53);
        put16(d, 12, 'h0806);
        mac.send(d);
        make_frame(d, 30, 0, 17, 53);
        mac.send(d);
        make_frame(d, 300, 0, 17, 53);
        mac.send(d);
      end
      wait_mac_drained();
      api.wait_cycles(150);
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
      api.cnt_read(1, 1);
      api.cnt_read(1, 0);
      for (int i = 0; i < 8; i++) api.tbl_check(T_UCODE, i);
      api.tbl_check(T_RULE, 0);
      api.tbl_check(T_CRIT, 64);
      api.tbl_check(T_DEFAULT, 0);
      begin
        logic [31:0] v;
        api.reg_read(REG_ID, v);
        if (v !== ID_VALUE) api.error($sformatf("ID %h", v));
        api.reg_read(REG_VERSION, v);
        if (v !== VERSION_VALUE) api.error($sformatf("VERSION %h", v));
      end
    endtask

    task test_random(int frames, int accesses);
      load_random_program();
      fork
        for (int i = 0; i < frames; i++) begin
          // gaps between and inside frames in the middle third
          mac.gap_pct = (i > frames / 3 && i < 2 * frames / 3) ? 10 : 0;
          send_random_frame(rand_len());
          while (mac.txq.size() > 8) @(api.tick);
        end
        for (int i = 0; i < accesses; i++) begin
          random_table_access();
          api.wait_cycles($urandom_range(20));
        end
      join
      wait_mac_drained();
      api.wait_cycles(150);
      check_all_counters();
    endtask

    task test_burst4();
      load_basic_program();
      mac.pace = 0;
      for (int burst = 0; burst < 40; burst++) begin
        int n = int'($urandom_range(4, 48));
        for (int i = 0; i < n; i++)
        send_frame($urandom_range(3) == 0 ? $urandom_range(42, 64) : 64, 1'($urandom_range(1)),
                   ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1) != 0) ? 53 : 80);
        wait_mac_drained();
        api.wait_cycles($urandom_range(30));
      end
      wait_mac_drained();
      api.wait_cycles(150);
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    task test_inband();
      load_basic_program();
      fork
        for (int i = 0; i < 3000; i++) begin
          send_frame($urandom_range(3) == 0 ? $urandom_range(65, 400) : 64, 1'($urandom_range(1)),
                     ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1) != 0) ? 53 : 80);
          while (mac.txq.size() > 8) @(api.tick);
        end
        for (int i = 0; i < 200; i++) begin
          random_table_access();
          api.wait_cycles($urandom_range(6));
        end
      join
      wait_mac_drained();
      api.wait_cycles(150);
      check_all_counters();
    endtask

    // stage the next entry while the previous command is in flight
    task test_stage_next();
      load_basic_program();
      fork
        for (int i = 0; i < 1500; i++) begin
          send_frame(64, 1'($urandom_range(1)), ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1
                     ) != 0) ? 53 : 80);
          while (mac.txq.size() > 8) @(api.tick);
        end
        begin
          int tbl = T_RULE;
          int addr = 4;
          api.stage(tbl, rand_rule());
          for (int i = 0; i < 40; i++) begin
            int next_tbl = (i % 2 != 0) ? T_RULE : T_ACTION;
            int next_addr = 4 + int'($urandom_range(model.rule_num - 5));
            api.cmd_issue(tbl, O_WRITE, addr);
            api.stage(next_tbl, next_tbl == T_RULE ? rand_rule() : rand_action());
            api.wait_not_busy();
            api.tbl_check(tbl, addr);
            tbl  = next_tbl;
            addr = next_addr;
          end
        end
      join
      wait_mac_drained();
      api.wait_cycles(150);
      check_all_counters();
    endtask

    task test_slverr();
      logic [31:0] v;
      load_basic_program();
      api.stage(T_RULE, rule_entry({1, 65}));
      api.cmd_issue(T_RULE, O_WRITE, 5);
      api.cmd_issue(T_RULE, O_WRITE, 6, RESP_SLVERR);
      api.cmd_issue(T_COUNTER, O_READ, 0, RESP_SLVERR);
      api.wait_not_busy();
      api.cmd_issue(9, O_WRITE, 0, RESP_SLVERR);
      api.cmd_issue(T_RULE, O_READ_CLEAR, 0, RESP_SLVERR);
      api.cmd_issue(T_CRIT, O_WRITE, CRIT_MAX, RESP_SLVERR);
      api.cmd_issue(T_COUNTER, O_READ, RULE_MAX, RESP_SLVERR);
      api.reg_read(REG_STATUS, v);
      if (v[0] !== 1'b0) api.error("BUSY set after refused commands");
      api.reg_read(REG_IRQ_STATUS, v);
      if (v[IRQ_CMD_REFUSED] !== 1'b1) api.error("IRQ_STATUS.CMD_REFUSED not set");
      if (v[IRQ_CMD_DONE] !== 1'b1) api.error("IRQ_STATUS.CMD_DONE not set");
      api.tbl_check(T_RULE, 5);
      api.tbl_check(T_RULE, 6);
      send_frame(64, 0, 6, 80);
      send_frame(64, 1, 6, 80);
    endtask

    task test_backpressure();
      load_basic_program();
      fork
        for (int i = 0; i < 5500; i++) begin
          send_frame(64, 1'($urandom_range(1)), ($urandom_range(1) != 0) ? 17 : 6, ($urandom_range(1
                     ) != 0) ? 53 : 80);
          while (mac.txq.size() > 8) @(api.tick);
        end
        begin
          api.wait_cycles(200);
          cons.stall_left = 40;
          api.wait_cycles(300);
          cons.stall_left = 150;
          api.wait_cycles(400);
          cons.ready_pct = 50;
          api.wait_cycles(600);
          cons.ready_pct  = 100;
          cons.stall_left = stall_cycles(REC_QUEUE_CAP) + 60;
          api.wait_cycles(cons.stall_left + 500);
          cons.stall_left = 90;
          api.wait_cycles(300);
          cons.stall_left = 30;
        end
      join
      wait_mac_drained();
      api.wait_cycles(300);
      if (model.stats[STAT_DEMOTED] == 0 || model.frames_lost == 0)
        api.error("the stalls did not demote and lose frames");
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // hit, read-and-clear, hit on one rule at varying spacings
    task test_counters();
      load_basic_program();
      for (int spacing = 0; spacing <= 4; spacing++) begin
        for (int rep = 0; rep < 6; rep++) begin
          send_frame(64, 0, 17, 80);
          if (rep % 2 != 0) send_frame(64, 0, 17, 80);
          api.wait_cycles(spacing);
          fork
            api.cnt_read(1, 1);
            begin
              api.wait_cycles(spacing + int'($urandom_range(3)));
              send_frame(64, 0, 17, 80);
              send_frame(64, 0, 17, 80);
            end
          join
          api.wait_cycles(int'($urandom_range(80)));
        end
      end
      wait_mac_drained();
      api.wait_cycles(150);
      api.cnt_read(1, 0);
    endtask

    task test_jumbo();
      load_basic_program();
      for (int i = 0; i < 60; i++) begin
        int r = int'($urandom_range(9));
        if (r < 4) send_frame($urandom_range(6000, 9600), 1'($urandom_range(1)), 17, 80);
        else if (r < 6) send_frame($urandom_range(9601, 12000), 0, 17, 53);
        else send_frame(64, 0, 17, 80);
      end
      wait_mac_drained();
      api.wait_cycles(200);
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // counters from random RAM contents after reset, both lanes
    task test_cnt_reset();
      begin
        ucode_t u = with_key(ucode_const(14, 1, 1), 12, 'hff, 13, 'hff);
        u.fields[0] = field(0, 12, 2);
        api.tbl_write(T_UCODE, 0, CMD_DATA_W'(u));
      end
      api.tbl_write(T_CRIT, 0, crit_entry('h0800, 'hffff));
      api.tbl_write(T_RULE, 3, rule_entry({0}));
      api.tbl_write(T_ACTION, 3, action_entry(64'h1234));
      for (int i = 0; i < 16; i++) send_frame(64 + 64 * (i % 3), 0, 17, 80);
      wait_mac_drained();
      api.wait_cycles(150);
      for (int r = 0; r < model.rule_num; r++) api.cnt_read(r, 0);
    endtask

    task do_reset(int cycles);
      api.rst_hold = cycles;
      while (api.rst_n) @(api.tick);
      while (!api.rst_n) @(api.tick);
    endtask

    task test_reset_mid();
      load_basic_program();
      for (int i = 0; i < 300; i++)
        send_frame($urandom_range(3) == 0 ? $urandom_range(65, 2000) : 64, 1'($urandom_range(1)),
                   17, 80);
      api.wait_cycles(120);
      do_reset(5);
      api.wait_cycles(20);
      wait_mac_drained();
      api.wait_cycles(200);

      // frame and host access in the first cycle after reset
      api.mac_gate_reset = 1;
      api.rst_hold = 6;
      while (api.rst_n) @(api.tick);
      mac.flush();
      mac.wire_end = 0;
      send_frame(64, 0, 17, 53);
      send_frame(64, 0, 17, 53);
      fork
        begin
          logic [31:0] v;
          api.reg_read(REG_ID, v);
          if (v !== ID_VALUE) api.error($sformatf("ID %h after reset", v));
        end
      join
      api.mac_gate_reset = 0;
      load_basic_program();
      for (int i = 0; i < 200; i++) send_frame(64, 1'($urandom_range(1)), 17, 53);
      wait_mac_drained();
      api.wait_cycles(150);
      for (int r = 0; r < 4; r++) api.cnt_read(r, 0);
    endtask

    // frame A in segment 3 of cycle c and segment 0 of c+1, frame B in segment 1 of
    // c+1, command accepted in cycle c
    task arm_split(byte unsigned a[], byte unsigned b[]);
      bus_t c0 = '0;
      bus_t c1 = '0;
      c0.valid[3] = 1;
      c0.sop[3] = 1;
      c0.handle[3] = handles.alloc();
      for (int j = 0; j < 64; j++) c0.data[3][8*j+:8] = a[j];
      c1.valid[0] = 1;
      c1.eop[0]   = 1;
      c1.empty[0] = EMPTY_W'(128 - a.size());
      for (int j = 64; j < a.size(); j++) c1.data[0][8*(j-64)+:8] = a[j];
      c1.valid[1] = 1;
      c1.sop[1] = 1;
      c1.eop[1] = 1;
      c1.handle[1] = handles.alloc();
      for (int j = 0; j < b.size(); j++) c1.data[1][8*j+:8] = b[j];
      api.armed_q = {c0, c1};
      api.arm_on_cmd = 1;
    endtask

    task test_dflt_split();
      byte unsigned a[];
      byte unsigned b[];
      load_basic_program();
      for (int rep = 0; rep < 4; rep++) begin
        send_frame(64, 1, 17, 80);
        wait_mac_drained();
        api.wait_cycles(20);
        make_frame(a, 100, 1, 17, 80);
        make_frame(b, 64, 1, 6, 80);
        arm_split(a, b);
        api.stage(T_DEFAULT, CMD_DATA_W'({32'($urandom()), 32'($urandom())}));
        api.cmd_issue(T_DEFAULT, O_WRITE, 0);
        api.wait_not_busy();
        if (api.arm_on_cmd) api.error("split frames not sent");
        api.wait_cycles(120);

        // counter clear between A and B on their rule
        make_frame(a, 100, 1, 17, 80);
        make_frame(b, 64, 1, 6, 80);
        arm_split(a, b);
        api.cnt_read(3, 1);
        if (api.arm_on_cmd) api.error("split frames not sent");
        api.wait_cycles(120);
        api.cnt_read(3, 0);
      end
    endtask

    task test_dflt_stall();
      load_basic_program();
      fork
        for (int i = 0; i < 1500; i++) begin
          send_frame(64, 1, ($urandom_range(1) != 0) ? 17 : 6, 80);
          while (mac.txq.size() > 8) @(api.tick);
        end
        for (int rep = 0; rep < 5; rep++) begin
          api.wait_cycles(100);
          cons.stall_left = 60 + int'($urandom_range(80));
          api.wait_cycles(20 + int'($urandom_range(40)));
          api.tbl_write(T_DEFAULT, 0, CMD_DATA_W'({32'($urandom()), 32'($urandom())}));
        end
      join
      wait_mac_drained();
    endtask

    // TCP data offset past a 64-byte frame, after frames leaving stale bytes
    task test_tcp_doff();
      byte unsigned d[];
      byte unsigned stale[3] = '{'h50, 'h00, 'h20};
      load_basic_program();
      for (int rep = 0; rep < 4; rep++) begin
        foreach (stale[s]) begin
          for (int k = 0; k < 2; k++) begin
            make_frame(d, 128, 1, 6, 80);
            put8(d, 66, int'(stale[s]));
            mac.send(d);
          end
          for (int k = 0; k < 2; k++) begin
            make_frame(d, 64, 1, 6, 80);
            mac.send(d);
          end
          wait_mac_drained();
          api.wait_cycles(int'($urandom_range(10)));
        end
      end
      wait_mac_drained();
      api.wait_cycles(150);
      api.cnt_read(3, 0);
    endtask

    // IPv6 fragment header with a non-zero reserved byte
    task test_frag_rsvd();
      byte unsigned d[];
      load_basic_program();
      for (int i = 0; i < 8; i++) begin
        d = new[96];
        fill_random(d);
        put16(d, 12, 'h86dd);
        put8(d, 14, 'h60);
        put8(d, 20, 44);
        put8(d, 54, 17);
        put8(d, 55, 'h5a + i);
        put16(d, 62 + 2, 53);
        mac.send(d);
      end
      wait_mac_drained();
      api.wait_cycles(150);
      api.cnt_read(0, 0);
      api.cnt_read(3, 0);
    endtask

    // a criterion never written after reset must not match
    task test_crit_unwritten();
      load_basic_program();
      api.tbl_write(T_RULE, 0, rule_entry({0, 2}));
      api.tbl_write(T_RULE, 1, rule_entry({0, 64}, {3}));
      for (int i = 0; i < 20; i++) send_frame(64, 0, 17, 53);
      wait_mac_drained();
      api.wait_cycles(150);
      api.cnt_read(0, 0);
      api.cnt_read(1, 0);
    endtask

    function bit hex_to_bits(string s, output logic [CMD_DATA_W-1:0] v);
      v = '0;
      for (int i = 0; i < s.len(); i++) begin
        byte c = s[i];
        logic [3:0] n;
        if (c >= "0" && c <= "9") n = 4'(int'(c) - int'("0"));
        else if (c >= "a" && c <= "f") n = 4'(int'(c) - int'("a") + 10);
        else if (c >= "A" && c <= "F") n = 4'(int'(c) - int'("A") + 10);
        else return 0;
        v = (v << 4) | CMD_DATA_W'(n);
      end
      return 1;
    endfunction

    function int table_by_name(string s);
      case (s)
        "start": return T_START;
        "jump": return T_JUMP;
        "ucode": return T_UCODE;
        "crit": return T_CRIT;
        "rule": return T_RULE;
        "action": return T_ACTION;
        "default": return T_DEFAULT;
        "counter": return T_COUNTER;
        default: return -1;
      endcase
    endfunction

    function string strip_comment(string line);
      for (int i = 0; i < line.len(); i++) if (line[i] == "#") return line.substr(0, i - 1);
      return line;
    endfunction

    task load_prog_file(string path);
      int fd = $fopen(path, "r");
      string line;
      int n = 0;
      if (fd == 0) begin
        api.error($sformatf("cannot open %s", path));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        string tname;
        string hex;
        int addr;
        int id;
        logic [CMD_DATA_W-1:0] v;
        line = strip_comment(line);
        if ($sscanf(line, "%s %d %s", tname, addr, hex) != 3) continue;
        id = table_by_name(tname);
        if (id < 0 || !hex_to_bits(hex, v)) begin
          api.error($sformatf("%s: bad line %s", path, line));
          continue;
        end
        api.tbl_write(id, addr, v);
        n++;
      end
      $fclose(fd);
      $display("%0d table writes from %s", n, path);
    endtask

    task send_frames_file(string path, output int n);
      int fd = $fopen(path, "r");
      string line;
      n = 0;
      if (fd == 0) begin
        api.error($sformatf("cannot open %s", path));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        string hex;
        byte unsigned d[];
        if ($sscanf(line, "%s", hex) != 1 || hex.len() < 2) continue;
        d = new[hex.len() / 2];
        foreach (d[i]) begin
          logic [CMD_DATA_W-1:0] v;
          if (!hex_to_bits(hex.substr(2 * i, 2 * i + 1), v)) api.error("bad frame byte");
          d[i] = v[7:0];
        end
        mac.send(d);
        n++;
        while (mac.txq.size() > 8) @(api.tick);
      end
      $fclose(fd);
    endtask

    task check_expect_file(string path, int frames);
      int fd = $fopen(path, "r");
      string line;
      int checked = 0;
      if (fd == 0) begin
        api.error($sformatf("cannot open %s", path));
        return;
      end
      while ($fgets(
          line, fd
      ) > 0) begin
        int idx;
        string rs;
        int rule;
        if ($sscanf(line, "%d %s", idx, rs) != 2) continue;
        if (!model.rule_log.exists(idx)) begin
          api.error($sformatf("frame %0d has no model result", idx));
          continue;
        end
        if (model.rule_log[idx] == -2) api.error($sformatf("frame %0d not classified", idx));
        if (rs == "x") continue;
        rule = rs.atoi();
        if (rs == "-1") rule = -1;
        if (model.rule_log[idx] != rule)
          api.error($sformatf(
                    "frame %0d: model rule %0d, tshark %0d", idx, model.rule_log[idx], rule));
        checked++;
      end
      $fclose(fd);
      $display("%0d of %0d frames checked against the expectation", checked, frames);
    endtask

    task test_std_stacks();
      string dir;
      int n;
      if (!$value$plusargs("STD_DIR=%s", dir)) dir = "build/tb/std";
      model.log_rules = 1;
      load_prog_file({dir, "/std.prog"});
      send_frames_file({dir, "/std.frames"}, n);
      if (n == 0) api.error("no standard frames");
      wait_mac_drained();
      drain();
      check_expect_file({dir, "/std.expect"}, n);
    endtask

    task run_test(string name);
      case (name)
        "smoke": test_smoke();
        "random": test_random(3000, 150);
        "random_long": test_random(20000, 600);
        "burst4": test_burst4();
        "inband": test_inband();
        "stage_next": test_stage_next();
        "slverr": test_slverr();
        "backpressure": test_backpressure();
        "counters": test_counters();
        "jumbo": test_jumbo();
        "cnt_reset": test_cnt_reset();
        "reset_mid": test_reset_mid();
        "dflt_split": test_dflt_split();
        "dflt_stall": test_dflt_stall();
        "tcp_doff": test_tcp_doff();
        "frag_rsvd": test_frag_rsvd();
        "crit_unwritten": test_crit_unwritten();
        "std_stacks": test_std_stacks();
        default: begin
          api.error($sformatf("unknown test %s", name));
        end
      endcase
    endtask

  endclass

endpackage
