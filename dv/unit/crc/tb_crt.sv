module tb_crt;
  import gec_pkg::*;

  parameter int CRIT_PER_BANK = CRIT_PER_BANK_MAX;
  parameter int CYCLES = 20000;

  localparam int LAT = CRT_LAT;
  localparam int HOT_NUM = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  lane_meta_t [LANE_NUM-1:0] in_meta;
  logic [LANE_NUM-1:0][CONT_NUM-1:0][CONT_W-1:0] in_cont;
  logic [LANE_NUM-1:0][CONT_NUM-1:0] in_cont_valid;
  lane_meta_t [LANE_NUM-1:0] out_meta;
  logic [LANE_NUM-1:0][CRIT_MAX-1:0] out_crit;
  cmd_t cmd;
  logic [CMD_DATA_W-1:0] cmd_data;
  logic cmd_done;
  logic [CRIT_W-1:0] cmd_rdata;

  gec_crt #(
      .CRIT_PER_BANK(CRIT_PER_BANK)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_meta      (in_meta),
      .i_cont      (in_cont),
      .i_cont_valid(in_cont_valid),
      .o_meta      (out_meta),
      .o_crit      (out_crit),
      .i_cmd       (cmd),
      .i_cmd_data  (cmd_data),
      .o_cmd_done  (cmd_done),
      .o_cmd_rdata (cmd_rdata)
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

  // reference table
  crit_t model[CRIT_MAX];
  int unsigned hot[HOT_NUM];

  function automatic logic [CRIT_MAX-1:0] expect_crit(logic [CONT_NUM-1:0][CONT_W-1:0] cont,
                                                      logic [CONT_NUM-1:0] cont_valid);
    logic [CRIT_MAX-1:0] crit = '0;
    for (int index = 0; index < CRIT_MAX; index++) begin
      int bank = index / CRIT_PER_BANK_MAX;
      crit[index] = model[index].valid && cont_valid[bank] &&
                    (((cont[bank] ^ model[index].value) & model[index].mask) == '0);
    end
    return crit;
  endfunction

  // expected outputs by cycle
  lane_meta_t [LANE_NUM-1:0] exp_meta[$];
  logic [LANE_NUM-1:0][CRIT_MAX-1:0] exp_crit[$];

  int errors = 0;
  int checks = 0;
  int hits = 0;
  int cycle = 0;

  // command state
  logic cmd_busy = 1'b0;
  int next_cmd = 0;
  int tok_cycle = -1;
  int done_due = -1;
  crit_t done_rdata;

  task automatic fail(string what);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic new_command();
    crit_t entry;
    int unsigned choice;
    int unsigned kind = pick(10);
    cmd.table_id = (kind < 7) ? TBL_CRIT : table_e'(pick(8));
    cmd.op = (pick(10) < 7) ? OP_WRITE : OP_READ;
    cmd.addr = TBL_ADDR_W'((pick(4) == 0) ? pick(CRIT_MAX) : hot[pick(HOT_NUM)]);
    entry.valid = pick(8) != 0;
    entry.value = CONT_W'(rnd());
    choice = pick(4);
    case (choice)
      0: entry.mask = '0;
      1: entry.mask = '1;
      2: entry.mask = CONT_W'(rnd()) & CONT_W'(rnd());
      default: entry.mask = CONT_W'(rnd());
    endcase
    for (int word = 0; word < CMD_DATA_WORDS; word++) cmd_data[word*32+:32] = 32'(rnd());
    cmd_data[CRIT_W-1:0] = entry;
    cmd_busy = 1'b1;
    tok_cycle = cycle + int'(pick(4));
  endtask

  // one index of the given bank that is often written
  function automatic int unsigned hot_in_bank(int unsigned bank);
    int unsigned index = hot[pick(HOT_NUM)];
    return bank * CRIT_PER_BANK_MAX + index % CRIT_PER_BANK_MAX;
  endfunction

  task automatic drive_cycle();
    lane_meta_t [LANE_NUM-1:0] meta;
    logic [LANE_NUM-1:0][CRIT_MAX-1:0] crit = '0;
    logic tok = cmd_busy && (cycle == tok_cycle);

    for (int lane = 0; lane < LANE_NUM; lane++) begin
      meta[lane] = lane_meta_t'(($bits(lane_meta_t))'({rnd(), rnd()}));
      meta[lane].tok = tok;
      meta[lane].valid = !tok && (pick(5) != 0);
      for (int bank = 0; bank < CONT_NUM; bank++) begin
        int unsigned index = hot_in_bank(bank);
        in_cont_valid[lane][bank] = pick(8) != 0;
        if (pick(3) != 0) begin
          in_cont[lane][bank] = model[index].value ^ (CONT_W'(rnd()) & ~model[index].mask);
        end else begin
          in_cont[lane][bank] = CONT_W'(rnd());
        end
      end
      if (meta[lane].valid) begin
        crit[lane] = expect_crit(in_cont[lane], in_cont_valid[lane]);
      end
    end
    in_meta = meta;
    exp_meta.push_back(meta);
    exp_crit.push_back(crit);

    // the token applies after every frame before it
    if (tok && (cmd.table_id == TBL_CRIT)) begin
      int unsigned entry = 32'(cmd.addr) % CRIT_PER_BANK_MAX;
      logic built = (32'(cmd.addr) < CRIT_MAX) && (entry < CRIT_PER_BANK);
      done_rdata = (built && model[cmd.addr].valid) ? model[cmd.addr] : '0;
      done_due   = cycle + 1;
      if ((cmd.op == OP_WRITE) && built) begin
        model[cmd.addr] = cmd_data[CRIT_W-1:0];
      end
    end else if (tok) begin
      cmd_busy = 1'b0;
      next_cmd = cycle + 3;
    end
  endtask

  task automatic check_cycle();
    lane_meta_t [LANE_NUM-1:0] meta;
    logic [LANE_NUM-1:0][CRIT_MAX-1:0] crit;
    if (exp_meta.size() >= LAT) begin
      meta = exp_meta.pop_front();
      crit = exp_crit.pop_front();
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
          hits += $countones(crit[lane]);
          if (out_crit[lane] != crit[lane]) begin
            for (int index = 0; index < CRIT_MAX; index++) begin
              if (out_crit[lane][index] != crit[lane][index]) begin
                fail($sformatf(
                     "lane %0d criterion %0d is %b, expected %b",
                     lane,
                     index,
                     out_crit[lane][index],
                     crit[lane][index]
                     ));
              end
            end
          end
        end
      end
    end

    // completion
    if (cmd_done) begin
      if (done_due != cycle) begin
        fail("unexpected done");
      end else if (cmd.op == OP_READ && cmd_rdata != done_rdata) begin
        fail($sformatf("read of %0d returned %h, expected %h", cmd.addr, cmd_rdata, done_rdata));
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
    for (int index = 0; index < CRIT_MAX; index++) begin
      model[index] = '0;
    end
    exp_meta.delete();
    exp_crit.delete();
    cmd_busy = 1'b0;
    done_due = -1;
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    for (int index = 0; index < HOT_NUM; index++) begin
      hot[index] = pick(CRIT_MAX);
    end
    reset_model();
    in_meta = '0;
    in_cont = '0;
    in_cont_valid = '0;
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
        // outputs stay idle until new input has passed
        for (int lane = 0; lane < LANE_NUM; lane++) begin
          if (out_meta[lane].valid || out_meta[lane].tok || cmd_done) fail("output after reset");
        end
      end

      if (!cmd_busy && (cycle >= next_cmd) && (pick(6) == 0)) new_command();
      drive_cycle();
    end

    $display("tb_crt CRIT_PER_BANK=%0d seed=%0d: %0d checks, %0d criteria hits, %0d errors",
             CRIT_PER_BANK, seed, checks, hits, errors);
    if (errors != 0 || hits == 0) $fatal(1, "FAIL tb_crt");
    $display("PASS tb_crt");
    $finish;
  end

endmodule
