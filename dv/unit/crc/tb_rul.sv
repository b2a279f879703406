module tb_rul;
  import gec_pkg::*;

  parameter int RULE_NUM = RULE_MAX;
  parameter int CYCLES = 8000;

  localparam int LAT = RUL_LAT;
  localparam int HOT_NUM = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  lane_meta_t [LANE_NUM-1:0] in_meta;
  logic [LANE_NUM-1:0][CRIT_MAX-1:0] in_crit;
  lane_meta_t [LANE_NUM-1:0] out_meta;
  logic [LANE_NUM-1:0] out_hit;
  rule_idx_t [LANE_NUM-1:0] out_rule;
  cmd_t cmd;
  logic [CMD_DATA_W-1:0] cmd_data;
  logic cmd_done;
  logic [RULE_W-1:0] cmd_rdata;

  gec_rul #(
      .RULE_NUM(RULE_NUM)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_meta     (in_meta),
      .i_crit     (in_crit),
      .o_meta     (out_meta),
      .o_rule_hit (out_hit),
      .o_rule     (out_rule),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (cmd_done),
      .o_cmd_rdata(cmd_rdata)
  );

  always #5 clk = ~clk;

  // seeded generator
  logic [63:0] rng;

  function automatic logic [63:0] rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(rnd() % 64'(range));
  endfunction

  function automatic logic [CRIT_MAX-1:0] rnd_wide();
    logic [CRIT_MAX-1:0] value;
    for (int word = 0; word < CRIT_MAX / 64; word++) value[word*64+:64] = rnd();
    return value;
  endfunction

  // reference rules and the behavioral compare
  rule_t model[RULE_MAX];
  int unsigned hot[HOT_NUM];

  int multi = 0;

  function automatic logic [RULE_IDX_W:0] expect_rule(logic [CRIT_MAX-1:0] crit);
    logic [RULE_IDX_W:0] first = '0;
    int match_count = 0;
    for (int rule = RULE_MAX - 1; rule >= 0; rule--) begin
      if (model[rule].valid && (((crit ^ model[rule].value) & model[rule].mask) == '0)) begin
        first = {1'b1, RULE_IDX_W'(rule)};
        match_count++;
      end
    end
    if (match_count > 1) multi++;
    return first;
  endfunction

  function automatic rule_t random_rule();
    rule_t entry;
    int unsigned kind;
    entry.valid = pick(10) != 0;
    entry.value = rnd_wide();
    entry.mask = '0;
    kind = pick(32);
    case (kind)
      0: entry.mask = '0;
      1, 2, 3, 4: entry.mask[pick(RULE_SEG_NUM)*RULE_SEG_W+:RULE_SEG_W] = rnd();
      5, 6, 7, 8: entry.mask = rnd_wide() & rnd_wide() & rnd_wide();
      9, 10, 11, 12, 13, 14: begin
        // a wider copy of another rule, so that both match one vector
        rule_t other = model[hot[pick(HOT_NUM)]];
        entry.value = other.value;
        entry.mask  = other.mask & rnd_wide();
      end
      default: begin
        int unsigned bits = 1 + pick(16);
        for (int bit_num = 0; bit_num < int'(bits); bit_num++) entry.mask[pick(CRIT_MAX)] = 1'b1;
      end
    endcase
    return entry;
  endfunction

  // expected outputs by cycle
  lane_meta_t [LANE_NUM-1:0] exp_meta[$];
  logic [LANE_NUM-1:0][RULE_IDX_W:0] exp_rule[$];

  int errors = 0;
  int checks = 0;
  int hits = 0;
  int cycle = 0;

  // command state
  logic cmd_busy = 1'b0;
  int next_cmd = 0;
  int tok_cycle = -1;
  int done_due = -1;
  rule_t done_rdata;
  int histogram[RULE_MAX];

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic new_command(logic fill);
    int unsigned kind = pick(10);
    cmd.table_id = (fill || kind < 7) ? TBL_RULE : table_e'(pick(8));
    cmd.op = (fill || pick(10) < 7) ? OP_WRITE : OP_READ;
    cmd.addr = TBL_ADDR_W'((fill || pick(3) != 0) ? hot[pick(HOT_NUM)] : pick(RULE_MAX));
    for (int word = 0; word < CMD_DATA_WORDS; word++) cmd_data[word*32+:32] = 32'(rnd());
    cmd_data[RULE_W-1:0] = random_rule();
    cmd_busy = 1'b1;
    tok_cycle = cycle + int'(pick(3));
  endtask

  task automatic drive_cycle();
    lane_meta_t [LANE_NUM-1:0] meta;
    logic [LANE_NUM-1:0][RULE_IDX_W:0] rule = '0;
    logic tok = cmd_busy && (cycle == tok_cycle);

    for (int lane = 0; lane < LANE_NUM; lane++) begin
      rule_t target = model[hot[pick(HOT_NUM)]];
      int unsigned choice;
      meta[lane] = lane_meta_t'(($bits(lane_meta_t))'({rnd(), rnd()}));
      meta[lane].tok = tok;
      meta[lane].valid = !tok && (pick(5) != 0);
      choice = pick(5);
      case (choice)
        0: in_crit[lane] = rnd_wide();
        1: begin
          // near miss on one compared bit
          logic [CRIT_MAX-1:0] flip = '0;
          flip[pick(CRIT_MAX)] = 1'b1;
          in_crit[lane] = (target.value ^ (rnd_wide() & ~target.mask)) ^ (flip & target.mask);
        end
        default: in_crit[lane] = target.value ^ (rnd_wide() & ~target.mask);
      endcase
      if (meta[lane].valid) begin
        rule[lane] = expect_rule(in_crit[lane]);
      end
    end
    in_meta = meta;
    exp_meta.push_back(meta);
    exp_rule.push_back(rule);

    // the token applies after every frame before it
    if (tok && (cmd.table_id == TBL_RULE)) begin
      logic built = 32'(cmd.addr) < RULE_NUM;
      done_rdata = (built && model[cmd.addr].valid) ? model[cmd.addr] : '0;
      done_due   = cycle + 1;
      if ((cmd.op == OP_WRITE) && built) begin
        model[cmd.addr] = cmd_data[RULE_W-1:0];
      end
    end else if (tok) begin
      cmd_busy = 1'b0;
      next_cmd = cycle + 3;
    end
  endtask

  task automatic check_cycle();
    lane_meta_t [LANE_NUM-1:0] meta;
    logic [LANE_NUM-1:0][RULE_IDX_W:0] rule;
    if (exp_meta.size() >= LAT) begin
      meta = exp_meta.pop_front();
      rule = exp_rule.pop_front();
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        checks++;
        if ({out_meta[lane].valid, out_meta[lane].tok} != {meta[lane].valid, meta[lane].tok}) begin
          fail($sformatf(
               "lane %0d meta valid/tok %b%b, expected %b%b",
               lane,
               out_meta[lane].valid,
               out_meta[lane].tok,
               meta[lane].valid,
               meta[lane].tok
               ));
        end else if ((meta[lane].valid || meta[lane].tok) && (out_meta[lane] != meta[lane])) begin
          fail($sformatf("lane %0d meta mismatch", lane));
        end
        if (meta[lane].valid) begin
          if (rule[lane][RULE_IDX_W]) begin
            hits++;
            histogram[rule[lane][RULE_IDX_W-1:0]]++;
          end
        end
        if ({out_hit[lane], out_rule[lane]} != rule[lane]) begin
          fail($sformatf(
               "lane %0d hit %b rule %0d, expected hit %b rule %0d",
               lane,
               out_hit[lane],
               out_rule[lane],
               rule[lane][RULE_IDX_W],
               rule[lane][RULE_IDX_W-1:0]
               ));
        end
      end
    end

    // completion
    if (cmd_done) begin
      if (done_due != cycle) begin
        fail("unexpected done");
      end else if (cmd.op == OP_READ && cmd_rdata != done_rdata) begin
        fail($sformatf("read of rule %0d returned a wrong entry", cmd.addr));
      end
    end else if (done_due == cycle) begin
      fail("missing done");
    end
    if (done_due == cycle) begin
      cmd_busy = 1'b0;
      done_due = -1;
      next_cmd = cycle + 3;
    end
  endtask

  task automatic reset_model();
    for (int rule = 0; rule < RULE_MAX; rule++) begin
      model[rule] = '0;
    end
    exp_meta.delete();
    exp_rule.delete();
    cmd_busy = 1'b0;
    done_due = -1;
  endtask

  initial begin
    int seed;
    int distinct = 0;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    for (int index = 0; index < HOT_NUM; index++) begin
      hot[index] = (pick(4) != 0) ? pick(RULE_NUM) : pick(RULE_MAX);
    end
    reset_model();
    in_meta = '0;
    in_crit = '0;
    cmd = '0;
    cmd_data = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_cycle();

      // reset in mid-traffic
      if (cycle == CYCLES / 2) begin
        rst_n   = 1'b0;
        in_meta = '0;
        reset_model();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        for (int lane = 0; lane < LANE_NUM; lane++) begin
          if (out_meta[lane].valid || out_meta[lane].tok || out_hit[lane] || cmd_done) begin
            fail("output after reset");
          end
        end
      end

      // the first cycles after each reset fill the table
      if (!cmd_busy && (cycle >= next_cmd)) begin
        if ((cycle % (CYCLES / 2)) < 600) new_command(1'b1);
        else if (pick(8) == 0) new_command(1'b0);
      end
      drive_cycle();
    end

    for (int rule = 0; rule < RULE_MAX; rule++) distinct += (histogram[rule] != 0) ? 1 : 0;
    $display("tb_rul RULE_NUM=%0d seed=%0d: %0d checks, %0d hits on %0d rules, %0d %s, %0d errors",
             RULE_NUM, seed, checks, hits, distinct, multi, "with several matching rules", errors);
    if (errors != 0 || hits == 0 || multi == 0) $fatal(1, "FAIL tb_rul");
    $display("PASS tb_rul");
    $finish;
  end

endmodule
