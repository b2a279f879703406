module gec_act_tb;
  import gec_pkg::*;

  localparam int RULE_NUM = 2 ** RULE_IDX_W;
  localparam int DONE_TIMEOUT = 100;
  localparam int QUEUE_LIMIT = CNT_QUEUE_DEPTH;
  localparam longint unsigned PKT_MASK = (64'd1 << PKT_CNT_W) - 1;
  localparam int EXPECT_DEPTH = 8;

  typedef enum int {
    DRIVE_IDLE,
    DRIVE_FRAME,
    DRIVE_TOKEN
  } drive_e;

  logic                                          clk;
  logic                                          rst_n;
  lane_meta_t [  LANE_NUM-1:0]                   meta;
  logic       [  LANE_NUM-1:0]                   rule_hit;
  rule_idx_t  [  LANE_NUM-1:0]                   rule;
  lane_res_t  [  LANE_NUM-1:0]                   res;
  logic       [  LANE_NUM-1:0][CNT_PUSH_NUM-1:0] cnt_valid;
  cnt_entry_t [  LANE_NUM-1:0][CNT_PUSH_NUM-1:0] cnt_entry;
  cmd_t                                          cmd;
  logic       [CMD_DATA_W-1:0]                   cmd_data;
  logic                                          cmd_done;
  logic       [ COUNTER_W-1:0]                   cmd_rdata;

  gec_act u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_meta     (meta),
      .i_rule_hit (rule_hit),
      .i_rule     (rule),
      .o_res      (res),
      .i_cnt_valid(cnt_valid),
      .i_cnt_entry(cnt_entry),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (cmd_done),
      .o_cmd_rdata(cmd_rdata)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // reference state
  logic            [ ACTION_W-1:0] model_action    [    RULE_NUM];
  logic                            model_valid     [    RULE_NUM];
  longint unsigned                 model_packets   [    LANE_NUM] [    RULE_NUM];
  longint unsigned                 model_bytes     [    LANE_NUM] [    RULE_NUM];

  // expected lane results, by cycle
  lane_res_t                       expect_res      [EXPECT_DEPTH] [    LANE_NUM];
  logic                            expect_present  [EXPECT_DEPTH] [    LANE_NUM];

  // command in flight
  logic                            cmd_busy;
  logic                            cmd_known;
  logic            [ LANE_NUM-1:0] cmd_tok_pushed;
  longint unsigned                 cmd_sum_packets;
  longint unsigned                 cmd_sum_bytes;
  logic            [COUNTER_W-1:0] cmd_expect;
  int                              cmd_count;

  // stimulus for the next cycle
  drive_e                          drive_kind      [    LANE_NUM];
  logic                            drive_hit       [    LANE_NUM];
  rule_idx_t                       drive_rule      [    LANE_NUM];
  int                              push_num        [    LANE_NUM];
  cnt_entry_t                      push_entry      [    LANE_NUM] [CNT_PUSH_NUM];

  int                              cycle;
  int                              errors;
  int                              checks;
  int                              queue_occupancy [    LANE_NUM];
  int unsigned                     seq_next;

  function automatic logic [31:0] rand32();
    return $urandom;
  endfunction

  function automatic lane_meta_t random_meta();
    lane_meta_t value;
    value = lane_meta_t'({rand32(), rand32(), rand32(), rand32()});
    return value;
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic clear_drive();
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      drive_kind[lane] = DRIVE_IDLE;
      drive_hit[lane]  = 1'b0;
      drive_rule[lane] = '0;
      push_num[lane]   = 0;
    end
  endtask

  // counter model
  task automatic model_count(input int lane, input cnt_entry_t entry);
    rule_idx_t addr;
    addr = cmd.addr[RULE_IDX_W-1:0];
    if (entry.tok) begin
      if (cmd_tok_pushed[lane]) begin
        fail($sformatf("second token in lane %0d", lane));
      end
      cmd_tok_pushed[lane] = 1'b1;
      cmd_sum_packets = (cmd_sum_packets + model_packets[lane][addr]) & PKT_MASK;
      cmd_sum_bytes = cmd_sum_bytes + model_bytes[lane][addr];
      case (cmd.op)
        OP_READ_CLEAR: begin
          model_packets[lane][addr] = 0;
          model_bytes[lane][addr]   = 0;
        end
        OP_WRITE: begin
          model_packets[lane][addr] = (lane == 0) ? 64'(cmd_data[PKT_CNT_W-1:0]) : 0;
          model_bytes[lane][addr]   = (lane == 0) ? cmd_data[127:64] : 0;
        end
        default: ;
      endcase
      if (&cmd_tok_pushed) begin
        cmd_expect = {cmd_sum_bytes, 16'd0, cmd_sum_packets[PKT_CNT_W-1:0]};
        cmd_known  = 1'b1;
      end
    end else begin
      model_packets[lane][entry.rule] = (model_packets[lane][entry.rule] + 1) & PKT_MASK;
      model_bytes[lane][entry.rule]   = model_bytes[lane][entry.rule] + 64'(entry.length);
    end
  endtask

  task automatic model_reset();
    for (int index = 0; index < RULE_NUM; index++) begin
      model_valid[index] = 1'b0;
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        model_packets[lane][index] = 0;
        model_bytes[lane][index]   = 0;
      end
    end
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      queue_occupancy[lane] = 0;
    end
    for (int slot = 0; slot < EXPECT_DEPTH; slot++) begin
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        expect_present[slot][lane] = 1'b0;
      end
    end
    cmd_busy = 1'b0;
  endtask

  // one clock cycle: drive, expect, check
  task automatic tick();
    logic token_cycle;

    token_cycle = drive_kind[0] == DRIVE_TOKEN;
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      if ((drive_kind[lane] == DRIVE_TOKEN) != token_cycle) begin
        fail("token not in both lanes");
      end
    end

    // lanes
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      lane_res_t expected;
      meta[lane]       = random_meta();
      rule_hit[lane]   = rand32() % 2 == 0;
      rule[lane]       = rule_idx_t'(rand32());
      meta[lane].valid = 1'b0;
      meta[lane].tok   = 1'b0;
      if (drive_kind[lane] == DRIVE_FRAME) begin
        meta[lane].valid = 1'b1;
        meta[lane].seq   = seq_t'(seq_next);
        seq_next++;
        rule_hit[lane] = drive_hit[lane];
        rule[lane]     = drive_rule[lane];
      end else if (drive_kind[lane] == DRIVE_TOKEN) begin
        meta[lane].tok = 1'b1;
        meta[lane].seq = seq_t'(seq_next);
      end
      expected.meta = meta[lane];
      expected.rule_hit = rule_hit[lane];
      expected.rule = rule[lane];
      expected.action_valid = meta[lane].valid && rule_hit[lane] && model_valid[rule[lane]];
      expected.action = expected.action_valid ? action_t'(model_action[rule[lane]]) : '0;
      expect_res[(cycle+ACT_LAT)%EXPECT_DEPTH][lane] = expected;
      expect_present[(cycle+ACT_LAT)%EXPECT_DEPTH][lane] = meta[lane].valid || meta[lane].tok;
    end

    // action commands at the token
    if (token_cycle && cmd_busy && cmd.table_id == TBL_ACTION) begin
      rule_idx_t addr;
      addr = cmd.addr[RULE_IDX_W-1:0];
      if (cmd.op == OP_WRITE) begin
        model_valid[addr]  = cmd_data[ACTION_W];
        model_action[addr] = cmd_data[ACTION_W-1:0];
        cmd_expect         = '0;
      end else begin
        cmd_expect = model_valid[addr] ? COUNTER_W'({1'b1, model_action[addr]}) : '0;
      end
      cmd_known = 1'b1;
    end

    // counter queue pushes
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      for (int slot = 0; slot < CNT_PUSH_NUM; slot++) begin
        cnt_valid[lane][slot] = slot < push_num[lane];
        cnt_entry[lane][slot] = cnt_entry_t'(rand32());
        if (slot < push_num[lane]) begin
          cnt_entry[lane][slot] = push_entry[lane][slot];
          if (push_entry[lane][slot].tok) begin
            cnt_entry[lane][slot].rule = rule_idx_t'(rand32());
          end
          model_count(lane, push_entry[lane][slot]);
        end
      end
      queue_occupancy[lane] += push_num[lane];
      if (queue_occupancy[lane] > QUEUE_LIMIT) begin
        fail($sformatf("stimulus overfills counter queue %0d", lane));
      end
    end

    @(posedge clk);
    cycle++;
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      if (queue_occupancy[lane] > push_num[lane]) begin
        queue_occupancy[lane]--;
      end
    end
    @(negedge clk);
    check_outputs();
    clear_drive();
  endtask

  task automatic check_outputs();
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      logic present;
      present = expect_present[cycle%EXPECT_DEPTH][lane];
      if (!present) begin
        if (res[lane].meta.valid || res[lane].meta.tok) begin
          fail($sformatf("lane %0d unexpected result", lane));
        end
      end else begin
        lane_res_t expected;
        expected = expect_res[cycle%EXPECT_DEPTH][lane];
        checks++;
        if ({res[lane].meta.valid, res[lane].meta.tok, res[lane].meta.seq} !=
            {expected.meta.valid, expected.meta.tok, expected.meta.seq}) begin
          fail($sformatf(
               "lane %0d meta valid/tok/seq %0b/%0b/%0d, expected %0b/%0b/%0d",
               lane,
               res[lane].meta.valid,
               res[lane].meta.tok,
               res[lane].meta.seq,
               expected.meta.valid,
               expected.meta.tok,
               expected.meta.seq
               ));
        end else if (expected.meta.valid) begin
          if (res[lane].meta != expected.meta) begin
            fail($sformatf("lane %0d meta fields differ", lane));
          end
          if (res[lane].rule_hit != expected.rule_hit || res[lane].rule != expected.rule) begin
            fail($sformatf(
                 "lane %0d rule %0b/%0d, expected %0b/%0d",
                 lane,
                 res[lane].rule_hit,
                 res[lane].rule,
                 expected.rule_hit,
                 expected.rule
                 ));
          end
          if (res[lane].action_valid != expected.action_valid) begin
            fail($sformatf(
                 "lane %0d rule %0d action_valid %0b, expected %0b",
                 lane,
                 expected.rule,
                 res[lane].action_valid,
                 expected.action_valid
                 ));
          end else if (expected.action_valid && res[lane].action != expected.action) begin
            fail($sformatf(
                 "lane %0d rule %0d action %h, expected %h",
                 lane,
                 expected.rule,
                 res[lane].action,
                 expected.action
                 ));
          end
        end
      end
    end
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      expect_present[cycle%EXPECT_DEPTH][lane] = 1'b0;
    end

    if (cmd_done) begin
      if (!cmd_busy || !cmd_known) begin
        fail("completion without a command token");
      end else begin
        checks++;
        if (cmd_rdata !== cmd_expect) begin
          fail($sformatf(
               "command table %0d op %0d addr %0d read %h, expected %h",
               cmd.table_id,
               cmd.op,
               cmd.addr,
               cmd_rdata,
               cmd_expect
               ));
        end
      end
      cmd_busy = 1'b0;
      cmd_count++;
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic start_cmd(input table_e table_id, input op_e op, input int addr,
                           input logic [127:0] value);
    if (cmd_busy) begin
      fail("command started while busy");
    end
    cmd.table_id = table_id;
    cmd.op       = op;
    cmd.addr     = TBL_ADDR_W'(addr);
    for (int word = 0; word < CMD_DATA_WORDS; word++) begin
      cmd_data[word*32+:32] = rand32();
    end
    cmd_data[127:0] = value;
    cmd_busy        = 1'b1;
    cmd_known       = 1'b0;
    cmd_tok_pushed  = '0;
    cmd_sum_packets = 0;
    cmd_sum_bytes   = 0;
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (cmd_busy && waited < DONE_TIMEOUT) begin
      tick();
      waited++;
    end
    if (cmd_busy) begin
      fail($sformatf(
           "command table %0d op %0d addr %0d never completed", cmd.table_id, cmd.op, cmd.addr));
      cmd_busy = 1'b0;
    end
    tick();
  endtask

  // action table access through a lane token
  task automatic action_cmd(input op_e op, input int addr, input logic valid,
                            input logic [ACTION_W-1:0] action);
    start_cmd(TBL_ACTION, op, addr, {63'd0, valid, action});
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      drive_kind[lane] = DRIVE_TOKEN;
    end
    tick();
    wait_done();
  endtask

  // counter access, token pushed in both lanes in one cycle
  task automatic counter_cmd(input op_e op, input int addr, input longint unsigned packets,
                             input longint unsigned bytes);
    start_cmd(TBL_COUNTER, op, addr, {bytes, 16'd0, packets[PKT_CNT_W-1:0]});
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      push_entry[lane][0] = '{tok: 1'b1, rule: '0, length: '0};
      push_num[lane]      = 1;
    end
    tick();
    wait_done();
  endtask

  task automatic counter_check(input int addr);
    counter_cmd(OP_READ, addr, 0, 0);
  endtask

  function automatic cnt_entry_t hit(input int rule_index, input int length);
    return '{tok: 1'b0, rule: rule_idx_t'(rule_index), length: len_t'(length)};
  endfunction

  function automatic cnt_entry_t token();
    return '{tok: 1'b1, rule: '0, length: '0};
  endfunction

  task automatic push(input int lane, input cnt_entry_t entry);
    push_entry[lane][push_num[lane]] = entry;
    push_num[lane]++;
  endtask

  task automatic drain();
    idle(12);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    model_reset();
    idle(cycles);
    rst_n = 1'b1;
  endtask

  // never-written entries after reset read as empty
  task automatic test_after_reset();
    int rules[6] = '{0, 1, 7, 128, 200, 255};
    counter_check(3);
    foreach (rules[index]) begin
      counter_check(rules[index]);
      action_cmd(OP_READ, rules[index], 1'b0, '0);
    end
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      drive_kind[lane] = DRIVE_FRAME;
      drive_hit[lane]  = 1'b1;
      drive_rule[lane] = rule_idx_t'(rules[lane]);
    end
    tick();

    // one hit per lane, then the sum of both banks
    push(0, hit(9, 1500));
    push(1, hit(9, 64));
    tick();
    drain();
    counter_check(9);
  endtask

  task automatic test_action();
    logic [ACTION_W-1:0] old_action;
    logic [ACTION_W-1:0] new_action;
    old_action = {rand32(), rand32()};
    new_action = {rand32(), rand32()};

    action_cmd(OP_WRITE, 1, 1'b1, old_action);
    action_cmd(OP_WRITE, 2, 1'b1, {rand32(), rand32()});
    action_cmd(OP_WRITE, 3, 1'b0, {rand32(), rand32()});
    action_cmd(OP_WRITE, 255, 1'b1, {rand32(), rand32()});
    repeat (2) begin
      for (int index = 0; index < 5; index++) begin
        drive_kind[0] = DRIVE_FRAME;
        drive_hit[0]  = 1'b1;
        drive_rule[0] = rule_idx_t'(index);
        drive_kind[1] = DRIVE_FRAME;
        drive_hit[1]  = index % 2 == 0;
        drive_rule[1] = rule_idx_t'(255 - index);
        tick();
      end
    end
    for (int index = 0; index < 5; index++) begin
      action_cmd(OP_READ, index, 1'b0, '0);
    end
    action_cmd(OP_READ, 255, 1'b0, '0);

    // frames one cycle either side of the token
    start_cmd(TBL_ACTION, OP_WRITE, 1, {63'd0, 1'b1, new_action});
    for (int step = 0; step < 3; step++) begin
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        drive_kind[lane] = (step == 1) ? DRIVE_TOKEN : DRIVE_FRAME;
        drive_hit[lane]  = 1'b1;
        drive_rule[lane] = 1;
      end
      tick();
    end
    wait_done();

    // invalidate with frames around it
    start_cmd(TBL_ACTION, OP_WRITE, 1, {63'd0, 1'b0, old_action});
    for (int step = 0; step < 3; step++) begin
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        drive_kind[lane] = (step == 1) ? DRIVE_TOKEN : DRIVE_FRAME;
        drive_hit[lane]  = 1'b1;
        drive_rule[lane] = 1;
      end
      tick();
    end
    wait_done();
    action_cmd(OP_READ, 1, 1'b0, '0);

    // read with frames on the same entry
    start_cmd(TBL_ACTION, OP_READ, 2, '0);
    for (int step = 0; step < 3; step++) begin
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        drive_kind[lane] = (step == 1) ? DRIVE_TOKEN : DRIVE_FRAME;
        drive_hit[lane]  = 1'b1;
        drive_rule[lane] = 2;
      end
      tick();
    end
    wait_done();
  endtask

  // hits on one rule at every spacing, one lane and alternating lanes
  task automatic test_spacing();
    for (int spacing = 0; spacing <= 4; spacing++) begin
      for (int mode = 0; mode < 3; mode++) begin
        int rule_index;
        rule_index = 20 + spacing * 3 + mode;
        for (int count = 0; count < 8; count++) begin
          int lane;
          lane = (mode == 2) ? count % 2 : mode;
          push(lane, hit(rule_index, 60 + rand32() % 9000));
          tick();
          idle(spacing);
        end
        drain();
        counter_check(rule_index);
      end
    end

    // several hits in one cycle, in one lane and in both
    for (int count = 1; count <= CNT_PUSH_NUM; count++) begin
      for (int slot = 0; slot < count; slot++) begin
        push(0, hit(40, 100 + slot));
        push(1, hit(40, 200 + slot));
      end
      tick();
    end
    drain();
    counter_check(40);

    // deep queue, every entry on one rule
    for (int step = 0; step < 7; step++) begin
      for (int slot = 0; slot < CNT_PUSH_NUM; slot++) begin
        push(0, hit(41, 64 + step));
      end
      tick();
    end
    drain();
    idle(30);
    counter_check(41);
  endtask

  // hit, token, hit on one rule at every spacing (design review DR1)
  task automatic test_token_spacing(input op_e op);
    for (int lead_gap = 0; lead_gap <= 4; lead_gap++) begin
      for (int trail_gap = 0; trail_gap <= 4; trail_gap++) begin
        for (int mode = 0; mode < 4; mode++) begin
          int rule_index;
          int first_lane;
          int second_lane;
          rule_index  = 50 + (lead_gap * 5 + trail_gap) % 16;
          first_lane  = mode % 2;
          second_lane = mode / 2;
          start_cmd(TBL_COUNTER, op, rule_index, {64'(rand32() % 100000), 16'd0, 48'(rand32())});
          tick();
          push(first_lane, hit(rule_index, 64 + rand32() % 1000));
          if (lead_gap == 0) begin
            // same cycle, next slot
            push(0, token());
            push(1, token());
          end else begin
            tick();
            idle(lead_gap - 1);
            push(0, token());
            push(1, token());
          end
          if (trail_gap == 0) begin
            push(second_lane, hit(rule_index, 64 + rand32() % 1000));
            tick();
          end else begin
            tick();
            idle(trail_gap - 1);
            push(second_lane, hit(rule_index, 64 + rand32() % 1000));
            tick();
          end
          wait_done();
          counter_check(rule_index);
        end
      end
    end
  endtask

  // write, then hits, and wrap of both counters
  task automatic test_write();
    counter_cmd(OP_WRITE, 70, 1000, 64000);
    push(0, hit(70, 100));
    push(1, hit(70, 200));
    tick();
    drain();
    counter_check(70);

    counter_cmd(OP_WRITE, 71, PKT_MASK, 64'hffff_ffff_ffff_ff00);
    push(1, hit(71, 256));
    tick();
    push(0, hit(71, 512));
    tick();
    drain();
    counter_check(71);
    counter_cmd(OP_READ_CLEAR, 71, 0, 0);
    counter_check(71);
  endtask

  // random traffic, commands and frames on a few rules
  task automatic test_random(input int cycles);
    int tok_wait[LANE_NUM];
    foreach (tok_wait[lane]) tok_wait[lane] = -1;
    for (int step = 0; step < cycles; step++) begin
      if (!cmd_busy && rand32() % 40 == 0) begin
        int choice;
        choice = rand32() % 4;
        if (choice == 3) begin
          start_cmd(TBL_ACTION, (rand32() % 2 == 0) ? OP_READ : OP_WRITE, rand32() % 8, {
                    63'd0, 1'(rand32() % 4 != 0), rand32(), rand32()});
        end else begin
          start_cmd(TBL_COUNTER, op_e'(choice), rand32() % 4, {
                    32'(rand32()), rand32(), 16'd0, 48'(rand32())});
          foreach (tok_wait[lane]) tok_wait[lane] = rand32() % 4;
        end
      end else if (cmd_busy && cmd.table_id == TBL_ACTION && !cmd_known && rand32() % 3 == 0) begin
        drive_kind[0] = DRIVE_TOKEN;
        drive_kind[1] = DRIVE_TOKEN;
      end
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        int count;
        int place;
        if (drive_kind[lane] != DRIVE_TOKEN && rand32() % 4 != 0) begin
          drive_kind[lane] = DRIVE_FRAME;
          drive_hit[lane]  = rand32() % 5 != 0;
          drive_rule[lane] = rule_idx_t'(rand32() % 10);
        end
        count = rand32() % 3 == 0 ? rand32() % (CNT_PUSH_NUM + 1) : 0;
        if (queue_occupancy[lane] + count > QUEUE_LIMIT - 8) begin
          count = 0;
        end
        if (tok_wait[lane] == 0 && count == CNT_PUSH_NUM) begin
          count--;
        end
        place = (tok_wait[lane] == 0) ? rand32() % (count + 1) : -1;
        for (int slot = 0; slot <= count; slot++) begin
          if (slot == place) begin
            push(lane, token());
            tok_wait[lane] = -1;
          end
          if (slot < count) begin
            push(lane, hit(rand32() % 4, 60 + rand32() % 9541));
          end
        end
        if (tok_wait[lane] > 0) begin
          tok_wait[lane]--;
        end
      end
      tick();
    end
    if (cmd_busy) begin
      wait_done();
    end
    drain();
    for (int index = 0; index < 4; index++) begin
      counter_check(index);
    end
  endtask

  // reset with counts in flight, then everything reads empty
  task automatic test_reset_mid_traffic();
    for (int index = 0; index < 4; index++) begin
      counter_cmd(OP_WRITE, 80 + index, 64'(12345 + index), 999999);
      action_cmd(OP_WRITE, 80 + index, 1'b1, {rand32(), rand32()});
    end
    for (int step = 0; step < 6; step++) begin
      for (int slot = 0; slot < 3; slot++) begin
        push(0, hit(80 + slot, 100));
        push(1, hit(81 + slot, 100));
      end
      tick();
    end
    apply_reset(2);

    // first cycle trail_gap reset
    counter_cmd(OP_READ, 80, 0, 0);
    for (int index = 0; index < 4; index++) begin
      counter_check(80 + index);
      action_cmd(OP_READ, 80 + index, 1'b0, '0);
    end
    push(0, hit(81, 300));
    push(1, hit(81, 400));
    tick();
    drain();
    counter_check(81);
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    void'($urandom(seed));
    errors    = 0;
    checks    = 0;
    cycle     = 0;
    seq_next  = 0;
    cmd_count = 0;
    cmd       = '0;
    cmd_data  = '0;
    rst_n     = 1'b0;
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      meta[lane]      = '0;
      rule_hit[lane]  = 1'b0;
      rule[lane]      = '0;
      cnt_valid[lane] = '0;
      cnt_entry[lane] = '0;
    end
    model_reset();
    clear_drive();
    @(negedge clk);
    apply_reset(4);

    test_after_reset();
    test_action();
    test_spacing();
    test_token_spacing(OP_READ_CLEAR);
    test_token_spacing(OP_READ);
    test_token_spacing(OP_WRITE);
    test_write();
    test_random(cycles);
    test_reset_mid_traffic();
    idle(10);

    $display("gec_act_tb: seed %0d, %0d cycles, %0d commands, %0d checks, %0d errors", seed, cycle,
             cmd_count, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("PASS");
      $finish;
    end else begin
      $fatal(1, "FAIL");
    end
  end

endmodule
