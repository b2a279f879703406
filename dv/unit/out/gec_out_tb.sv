// helpers take int arguments and keep only the bits a field needs
/* verilator lint_off UNUSEDSIGNAL */
module gec_out_tb;
  import gec_pkg::*;

  // release to presentation with an idle output
  localparam int OUT_DELAY = 2;
  localparam int RES_LEAD = 4;
  localparam int CNT_DELAY = 2;

  localparam action_t DEFAULT_A = 64'h0000_1111_0000_00a1;
  localparam action_t DEFAULT_B = 64'h0000_2222_0000_00b2;
  localparam action_t DEFAULT_C = 64'h0000_3333_0000_00c3;
  localparam action_t DEFAULT_D = 64'h0000_4444_0000_00d4;

  typedef struct {
    rec_t      rec;
    lane_res_t res;
  } frame_t;

  typedef struct {
    cnt_entry_t entry;
    int         at;
  } cnt_exp_t;

  typedef struct {
    logic [ACTION_W-1:0] rdata;
    int                  at;
  } done_exp_t;

  typedef struct {
    int classified;
    int no_rule;
    int demoted;
    int lost;
    int exc_overrun;
    int exc_trunc;
    int exc_zero;
    int exc_layers;
    int mac_err;
    int oversize;
    int desc_out;
  } ev_count_t;

  logic                                           clk;
  logic                                           rst_n;
  lane_res_t  [   LANE_NUM-1:0]                   res;
  logic       [    SEG_NUM-1:0]                   rel_valid;
  rec_t       [    SEG_NUM-1:0]                   rel_rec;
  logic       [   LANE_NUM-1:0][CNT_PUSH_NUM-1:0] cnt_valid;
  cnt_entry_t [   LANE_NUM-1:0][CNT_PUSH_NUM-1:0] cnt_entry;
  logic                                           tvalid;
  logic                                           tready;
  logic       [AXIS_DATA_W-1:0]                   tdata;
  logic       [AXIS_KEEP_W-1:0]                   tkeep;
  logic                                           tlast;
  cmd_t                                           cmd;
  logic       [ CMD_DATA_W-1:0]                   cmd_data;
  logic                                           cmd_done;
  logic       [   ACTION_W-1:0]                   cmd_rdata;
  out_ev_t                                        ev;

  gec_out u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_res        (res),
      .i_rel_valid  (rel_valid),
      .i_rel_rec    (rel_rec),
      .o_cnt_valid  (cnt_valid),
      .o_cnt_entry  (cnt_entry),
      .o_axis_tvalid(tvalid),
      .i_axis_tready(tready),
      .o_axis_tdata (tdata),
      .o_axis_tkeep (tkeep),
      .o_axis_tlast (tlast),
      .i_cmd        (cmd),
      .i_cmd_data   (cmd_data),
      .o_cmd_done   (cmd_done),
      .o_cmd_rdata  (cmd_rdata),
      .o_ev         (ev)
  );

  // schedules, keyed by cycle
  rec_t                        rel_sched       [int]      [$];
  lane_res_t                   res_sched       [int];
  bit                          stall_sched     [int];
  cmd_t                        cmd_sched       [int];
  action_t                     cmd_data_sched  [int];
  frame_t                      frames          [int];
  int                          rel_of          [int];
  int                          lane_next       [LANE_NUM];

  // expectations
  desc_t                       exp_desc_q      [       $];
  int                          exp_at_q        [       $];
  cnt_exp_t                    exp_cnt_q       [LANE_NUM] [$];
  done_exp_t                   exp_done_q      [       $];
  ev_count_t                   ev_seen;
  ev_count_t                   ev_exp;

  int                          cyc;
  int                          res_lead;
  int                          rst_until;
  int                          errors;
  int                          errors_reported;
  int                          beats;
  logic                        tvalid_prev;
  logic                        tready_prev;
  logic      [AXIS_DATA_W-1:0] tdata_prev;
  logic      [AXIS_KEEP_W-1:0] tkeep_prev;
  logic                        rst_prev;

  // planned tokens, in release order
  int                          plan_tok_b      [       $];
  int                          plan_tok_kind   [       $];
  action_t                     plan_tok_value  [       $];
  int                          next_seq;
  int                          last_demoted;
  int                          lane_turn;

  // store coverage: pushes and pops of one cycle, fill level and push
  localparam int FILL_COVER = 18;
  bit seen_push_pop [int];
  bit seen_fill_push[int];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus helpers
  function automatic action_t own_action(int seq);
    return action_t'({32'hacac_5a5a, seq_t'(seq), seq_t'(seq * 3)});
  endfunction

  function automatic int key(int at, int lane);
    return at * LANE_NUM + lane;
  endfunction

  function automatic void add_frame(int seq, int rel, int disp, int lane = 0, int hit = 1,
                                    int rule = 0, int act_valid = 1, cause_e cause = CAUSE_QFULL,
                                    exc_t exc = '0, int layer_cnt = 2);
    frame_t f;
    int at;
    f.rec = '0;
    f.rec.seq = seq_t'(seq);
    f.rec.handle = handle_t'(32'h4000 + seq);
    f.rec.length = len_t'(64 + (seq * 37) % 1500);
    f.rec.mac_err = (seq % 7) == 3;
    f.rec.oversize = (seq % 11) == 5;
    f.rec.dispatched = disp != 0;
    f.rec.lane = (disp != 0) && (lane != 0);
    f.rec.cause = (disp != 0) ? CAUSE_NONE : cause;
    rel_sched[rel].push_back(f.rec);
    rel_of[seq] = rel;
    f.res = '0;
    if (disp != 0) begin
      f.res.meta.valid = 1'b1;
      f.res.meta.seq = seq_t'(seq);
      f.res.meta.exc = exc;
      f.res.meta.layer_cnt = LAYER_CNT_W'(layer_cnt);
      for (int k = 0; k < layer_cnt; k++) begin
        f.res.meta.layer_off[k] = layer_off_t'(14 * k + seq % 5);
      end
      f.res.rule_hit = hit != 0;
      // a rule index without a hit must not reach the descriptor
      f.res.rule = (hit != 0) ? rule_idx_t'(rule) : rule_idx_t'(8'hee);
      f.res.action = own_action(seq);
      f.res.action_valid = (hit != 0) && (act_valid != 0);

      // lane result a few cycles ahead of release, one per lane per cycle, in order
      at = (rel - res_lead > lane_next[lane]) ? rel - res_lead : lane_next[lane];
      if (at <= cyc) at = cyc + 1;
      while (res_sched.exists(key(at, lane))) at++;
      if (at >= rel) $fatal(1, "test bug: result of frame %0d cannot precede its release", seq);
      res_sched[key(at, lane)] = f.res;
      lane_next[lane] = at + 1;
    end
    frames[seq] = f;
    if (f.rec.mac_err) ev_exp.mac_err++;
    if (f.rec.oversize) ev_exp.oversize++;
  endfunction

  function automatic void add_token(int at, int seq);
    lane_res_t t;
    t = '0;
    t.meta.tok = 1'b1;
    t.meta.seq = seq_t'(seq);
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      if (res_sched.exists(key(at, lane)))
        $fatal(1, "test bug: token meets a result in cycle %0d", at);
      res_sched[key(at, lane)] = t;
    end
  endfunction

  function automatic void set_cmd(int at, table_e table_id, op_e op, action_t data = '0,
                                  int addr = 0);
    cmd_sched[at] = '{table_id: table_id, op: op, addr: TBL_ADDR_W'(addr)};
    cmd_data_sched[at] = data;
  endfunction

  function automatic void stall(int from, int to);
    for (int c = from; c <= to; c++) stall_sched[c] = 1'b1;
  endfunction

  // expectation helpers
  function automatic void expect_classified(int seq, action_t action, int at = -1);
    desc_t  d;
    frame_t f;
    f = frames[seq];
    d = '0;
    d.handle = f.rec.handle;
    d.seq = f.rec.seq;
    d.length = f.rec.length;
    d.classified = 1'b1;
    d.rule_hit = f.res.rule_hit;
    d.rule = f.res.rule_hit ? f.res.rule : '0;
    d.cause = CAUSE_NONE;
    d.mac_err = f.rec.mac_err;
    d.oversize = f.rec.oversize;
    d.exc = f.res.meta.exc;
    d.action = action;
    d.layer_cnt = f.res.meta.layer_cnt;
    d.lane = f.rec.lane;
    d.layer_off = f.res.meta.layer_off;
    exp_desc_q.push_back(d);
    exp_at_q.push_back(at);
    ev_exp.classified++;
    ev_exp.desc_out++;
    if (!f.res.rule_hit) ev_exp.no_rule++;
    if (f.res.meta.exc.overrun) ev_exp.exc_overrun++;
    if (f.res.meta.exc.trunc) ev_exp.exc_trunc++;
    if (f.res.meta.exc.zero_len) ev_exp.exc_zero++;
    if (f.res.meta.exc.layers) ev_exp.exc_layers++;
  endfunction

  function automatic void expect_unclassified(int seq, cause_e cause, action_t action, int at = -1);
    desc_t  d;
    frame_t f;
    f = frames[seq];
    d = '0;
    d.handle = f.rec.handle;
    d.seq = f.rec.seq;
    d.length = f.rec.length;
    d.cause = cause;
    d.mac_err = f.rec.mac_err;
    d.oversize = f.rec.oversize;
    d.action = action;
    exp_desc_q.push_back(d);
    exp_at_q.push_back(at);
    ev_exp.desc_out++;
    if (cause == CAUSE_DEMOTED) ev_exp.demoted++;
  endfunction

  function automatic void expect_lost(int seq);
    if (!frames.exists(seq)) $fatal(1, "test bug: frame %0d unknown", seq);
    ev_exp.lost++;
  endfunction

  // at is the release cycle that carries the update or the token
  // at is the cycle that releases the update or applies the token
  function automatic void expect_count(int lane, int seq, int at = -1);
    cnt_exp_t e;
    e.entry = '0;
    e.entry.rule = frames[seq].res.rule;
    e.entry.length = frames[seq].rec.length;
    e.at = (at < 0) ? -1 : at + CNT_DELAY;
    exp_cnt_q[lane].push_back(e);
  endfunction

  function automatic void expect_count_token(int at = -1);
    cnt_exp_t e;
    e.entry = '0;
    e.entry.tok = 1'b1;
    e.at = (at < 0) ? -1 : at + CNT_DELAY;
    for (int lane = 0; lane < LANE_NUM; lane++) exp_cnt_q[lane].push_back(e);
  endfunction

  function automatic void expect_done(action_t rdata, int at = -1);
    exp_done_q.push_back('{rdata: rdata, at: at});
  endfunction

  function automatic string desc_text(desc_t d);
    return $sformatf(
        "seq=%0d handle=%h len=%0d cls=%b hit=%b rule=%0d cause=%0d mac=%b ovs=%b exc=%b act=%h cnt=%0d lane=%b off=%h",
        d.seq,
        d.handle,
        d.length,
        d.classified,
        d.rule_hit,
        d.rule,
        d.cause,
        d.mac_err,
        d.oversize,
        d.exc,
        d.action,
        d.layer_cnt,
        d.lane,
        d.layer_off
    );
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, text);
  endfunction

  // drive inputs for the cycle that starts at this falling edge
  initial
    forever begin
      @(negedge clk);
      cyc = cyc + 1;
      rst_n = !(cyc <= rst_until);
      rel_valid = '0;
      rel_rec = '0;
      if (rel_sched.exists(cyc)) begin
        foreach (rel_sched[cyc][i]) begin
          rel_valid[i] = 1'b1;
          rel_rec[i]   = rel_sched[cyc][i];
        end
      end
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        res[lane] = res_sched.exists(key(cyc, lane)) ? res_sched[key(cyc, lane)] : '0;
      end
      tready = !stall_sched.exists(cyc);
      if (cmd_sched.exists(cyc)) begin
        cmd = cmd_sched[cyc];
        cmd_data = '0;
        cmd_data[ACTION_W-1:0] = cmd_data_sched[cyc];
        cmd_data[CMD_DATA_W-1:ACTION_W] = {(CMD_DATA_W - ACTION_W) / 16{16'hdead}};
      end
    end

  // store traffic, sampled like a register
  initial
    forever begin
      @(posedge clk);
      if (rst_n === 1'b1) begin
        seen_push_pop[int'(u_dut.rec_push_num)*8+int'(u_dut.rec_pop_num)] = 1'b1;
        if (int'(u_dut.rec_count) < FILL_COVER) begin
          seen_fill_push[int'(u_dut.rec_count)*8+int'(u_dut.rec_push_num)] = 1'b1;
        end
      end
    end

  // checks on the values of each cycle
  initial
    forever begin
      @(posedge clk);
      if (rst_prev === 1'b0) begin
        if (tvalid !== 1'b0) fail("tvalid high after a reset cycle");
        if (cnt_valid !== '0) fail("counter entries after a reset cycle");
        if (cmd_done !== 1'b0) fail("command done after a reset cycle");
      end
      if (rst_n) begin
        if (tlast !== 1'b1) fail("tlast low");
        if (tvalid_prev && !tready_prev) begin
          if (!tvalid || tdata !== tdata_prev || tkeep !== tkeep_prev) begin
            fail("beat changed before it was taken");
          end
        end

        // descriptors
        if (tvalid && tready) begin
          int slots;
          slots = 0;
          beats++;
          for (int s = 0; s < DESC_SLOTS; s++) begin
            if (tkeep[s*32+:32] == '1) slots = s + 1;
          end
          if (slots == 0 || tkeep !== AXIS_KEEP_W'((AXIS_KEEP_W + 1)'(1) << (slots * 32)) - 1'b1) begin
            fail($sformatf("bad tkeep %h", tkeep));
          end
          for (int s = 0; s < slots; s++) begin
            desc_t got;
            got = desc_t'(tdata[s*DESC_W+:DESC_W]);
            if (exp_desc_q.size() == 0) begin
              fail($sformatf("unexpected descriptor %s", desc_text(got)));
            end else begin
              desc_t want;
              int at;
              want = exp_desc_q.pop_front();
              at   = exp_at_q.pop_front();
              if (got !== want) begin
                fail($sformatf(
                     "descriptor mismatch\n  got  %s\n  want %s", desc_text(got), desc_text(want)));
              end
              if (at >= 0 && at != cyc) begin
                fail($sformatf("seq %0d presented in cycle %0d, expected %0d", want.seq, cyc, at));
              end
            end
          end
        end

        // counter queue entries
        for (int lane = 0; lane < LANE_NUM; lane++) begin
          for (int s = 0; s < CNT_PUSH_NUM; s++) begin
            if (cnt_valid[lane][s]) begin
              if (exp_cnt_q[lane].size() == 0) begin
                fail($sformatf("unexpected counter entry lane %0d %p", lane, cnt_entry[lane][s]));
              end else begin
                cnt_exp_t want;
                want = exp_cnt_q[lane].pop_front();
                if (cnt_entry[lane][s] !== want.entry) begin
                  fail($sformatf(
                       "counter entry lane %0d slot %0d got %p want %p",
                       lane,
                       s,
                       cnt_entry[lane][s],
                       want.entry
                       ));
                end
                if (want.at >= 0 && want.at != cyc) begin
                  fail($sformatf(
                       "counter entry lane %0d in cycle %0d, expected %0d", lane, cyc, want.at));
                end
              end
            end
          end
        end

        // command completion
        if (cmd_done) begin
          if (exp_done_q.size() == 0) begin
            fail("unexpected command done");
          end else begin
            done_exp_t want;
            want = exp_done_q.pop_front();
            if (cmd_rdata !== want.rdata)
              fail($sformatf("rdata %h, expected %h", cmd_rdata, want.rdata));
            if (want.at >= 0 && want.at != cyc) begin
              fail($sformatf("command done in cycle %0d, expected %0d", cyc, want.at));
            end
          end
        end

        // events
        ev_seen.classified += int'(ev.classified);
        ev_seen.no_rule += int'(ev.no_rule);
        ev_seen.demoted += int'(ev.demoted);
        if (ev.demoted != '0) last_demoted = cyc;
        ev_seen.lost += int'(ev.lost);
        ev_seen.exc_overrun += int'(ev.exc_overrun);
        ev_seen.exc_trunc += int'(ev.exc_trunc);
        ev_seen.exc_zero += int'(ev.exc_zero);
        ev_seen.exc_layers += int'(ev.exc_layers);
        ev_seen.mac_err += int'(ev.mac_err);
        ev_seen.oversize += int'(ev.oversize);
        ev_seen.desc_out += int'(ev.desc_out);
      end
      tvalid_prev = tvalid && rst_n;
      tready_prev = tready;
      tdata_prev = tdata;
      tkeep_prev = tkeep;
      rst_prev = rst_n;
    end

  // scenario control
  task automatic wait_cycle(int at);
    while (cyc < at) @(posedge clk);
  endtask

  task automatic reset_dut(int cycles = 3);
    rst_until = cyc + cycles;
    wait_cycle(rst_until);
    rel_sched.delete();
    res_sched.delete();
    stall_sched.delete();
    frames.delete();
    rel_of.delete();
    plan_tok_b.delete();
    plan_tok_kind.delete();
    plan_tok_value.delete();
    next_seq  = 0;
    lane_turn = 0;
    exp_desc_q.delete();
    exp_at_q.delete();
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      exp_cnt_q[lane].delete();
      lane_next[lane] = 0;
    end
    exp_done_q.delete();
    ev_seen = '{default: 0};
    ev_exp  = '{default: 0};
  endtask

  task automatic finish(string name, int timeout = 400);
    int limit;
    limit = cyc + timeout;
    while (cyc < limit && (exp_desc_q.size() != 0 || exp_cnt_q[0].size() != 0 ||
                           exp_cnt_q[1].size() != 0 || exp_done_q.size() != 0)) begin
      @(posedge clk);
    end
    // let late events and stray outputs show up
    wait_cycle(cyc + 8);
    if (exp_desc_q.size() != 0) fail($sformatf("%0d descriptors missing", exp_desc_q.size()));
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      if (exp_cnt_q[lane].size() != 0) begin
        fail($sformatf("%0d counter entries missing in lane %0d", exp_cnt_q[lane].size(), lane));
      end
    end
    if (exp_done_q.size() != 0) fail("command done missing");
    if (ev_seen != ev_exp) fail($sformatf("events\n  got  %p\n  want %p", ev_seen, ev_exp));
    $display("%-28s %s", name, (errors == errors_reported) ? "checked" : "FAILED");
    errors_reported = errors;
  endtask

  // scenarios
  task automatic groups_of_four();
    int r;
    reset_dut();
    r = cyc + 20;

    // one group of four and one with two pops from lane 0
    add_frame(0, r, 1, 0, 1, 5);
    add_frame(1, r, 1, 1, 1, 9);
    add_frame(2, r, 1, 0, 0);
    add_frame(3, r, 1, 1, 1, 3, 0);
    add_frame(4, r + 1, 0, .cause(CAUSE_QFULL));
    add_frame(5, r + 1, 0, .cause(CAUSE_AGE));
    add_frame(6, r + 1, 1, 0, 1, 5, 1, .exc(4'b0010), .layer_cnt(3));
    add_frame(7, r + 1, 1, 0, 1, 200, 1, .layer_cnt(10));

    // default action is zero after reset
    expect_classified(0, own_action(0), r + OUT_DELAY);
    expect_classified(1, own_action(1), r + OUT_DELAY);
    expect_classified(2, '0, r + OUT_DELAY);
    expect_classified(3, '0, r + OUT_DELAY);
    expect_unclassified(4, CAUSE_QFULL, '0, r + 1 + OUT_DELAY);
    expect_unclassified(5, CAUSE_AGE, '0, r + 1 + OUT_DELAY);
    expect_classified(6, own_action(6), r + 1 + OUT_DELAY);
    expect_classified(7, own_action(7), r + 1 + OUT_DELAY);

    expect_count(0, 0, r);
    expect_count(0, 6, r + 1);
    expect_count(0, 7, r + 1);
    expect_count(1, 1, r);
    expect_count(1, 3, r);

    // a consumer stall of one beat: the next beat waits
    add_frame(8, r + 4, 0);
    add_frame(9, r + 5, 1, 1, 1, 17);
    stall(r + 6, r + 6);
    expect_unclassified(8, CAUSE_QFULL, '0, r + 7);
    expect_classified(9, own_action(9), r + 8);
    expect_count(1, 9, r + 5);
    finish("groups_of_four");
  endtask

  task automatic default_split();
    int r;
    reset_dut();
    r = cyc + 20;

    // write with the release order already at the token
    set_cmd(r - 10, TBL_DEFAULT, OP_WRITE, DEFAULT_A);
    add_token(r - 9, 0);
    expect_done(DEFAULT_A, r - 8);
    for (int seq = 0; seq < 4; seq++) begin
      add_frame(seq, r, seq % 2, 0, 0);
      if (seq % 2 == 1) expect_classified(seq, DEFAULT_A, r + OUT_DELAY);
      else expect_unclassified(seq, CAUSE_QFULL, DEFAULT_A, r + OUT_DELAY);
    end

    // write between the second and third frame of one release group
    set_cmd(r + 2, TBL_DEFAULT, OP_WRITE, DEFAULT_B);
    add_token(r + 3, 6);
    add_frame(4, r + 6, 0, .cause(CAUSE_AGE));
    add_frame(5, r + 6, 1, 0, 0);
    add_frame(6, r + 6, 1, 1, 0);
    add_frame(7, r + 6, 1, 0, 1, 44, 0);
    add_frame(8, r + 7, 1, 1, 1, 45, 1);
    add_frame(9, r + 7, 0);
    expect_unclassified(4, CAUSE_AGE, DEFAULT_A, r + 6 + OUT_DELAY);
    expect_classified(5, DEFAULT_A, r + 6 + OUT_DELAY);
    expect_classified(6, DEFAULT_B, r + 6 + OUT_DELAY);
    expect_classified(7, DEFAULT_B, r + 6 + OUT_DELAY);
    expect_classified(8, own_action(8), r + 7 + OUT_DELAY);
    expect_unclassified(9, CAUSE_QFULL, DEFAULT_B, r + 7 + OUT_DELAY);
    expect_done(DEFAULT_B, r + 7);
    expect_count(0, 7, r + 6);
    expect_count(1, 8, r + 7);

    // read with the release order already at the token
    set_cmd(r + 10, TBL_DEFAULT, OP_READ);
    add_token(r + 11, 10);
    expect_done(DEFAULT_B, r + 12);

    // write whose token comes after its place was released: it takes effect
    // from the cycle after its arrival
    set_cmd(r + 14, TBL_DEFAULT, OP_WRITE, DEFAULT_C);
    add_frame(10, r + 15, 0);
    add_frame(11, r + 15, 0);
    add_token(r + 18, 10);
    add_frame(12, r + 18, 0);
    add_frame(13, r + 19, 0);
    expect_unclassified(10, CAUSE_QFULL, DEFAULT_B, r + 15 + OUT_DELAY);
    expect_unclassified(11, CAUSE_QFULL, DEFAULT_B, r + 15 + OUT_DELAY);
    expect_unclassified(12, CAUSE_QFULL, DEFAULT_B, r + 18 + OUT_DELAY);
    expect_done(DEFAULT_C, r + 20);
    expect_unclassified(13, CAUSE_QFULL, DEFAULT_C, r + 19 + OUT_DELAY);

    // write that arrives in the cycle of its own release group
    set_cmd(r + 22, TBL_DEFAULT, OP_WRITE, DEFAULT_D);
    add_token(r + 24, 16);
    for (int seq = 14; seq < 18; seq++) begin
      add_frame(seq, r + 24, 0);
      expect_unclassified(seq, CAUSE_QFULL, seq < 16 ? DEFAULT_C : DEFAULT_D, r + 24 + OUT_DELAY);
    end
    expect_done(DEFAULT_D, r + 25);

    // tokens of other tables pass by
    set_cmd(r + 28, TBL_RULE, OP_WRITE, DEFAULT_A);
    add_token(r + 29, 18);
    add_frame(18, r + 30, 0);
    expect_unclassified(18, CAUSE_QFULL, DEFAULT_D, r + 30 + OUT_DELAY);
    finish("default_split");
  endtask

  task automatic default_during_stall();
    int r;
    reset_dut();
    r = cyc + 20;
    set_cmd(r - 10, TBL_DEFAULT, OP_WRITE, DEFAULT_A);
    add_token(r - 9, 0);
    expect_done(DEFAULT_A, r - 8);

    // the consumer stops before the first beat and resumes later
    stall(r, r + 15);
    for (int seq = 0; seq < 6; seq++) begin
      add_frame(seq, r + seq / 2, int'(seq % 3 != 0), seq % 2, 0);
    end
    set_cmd(r + 4, TBL_DEFAULT, OP_WRITE, DEFAULT_B);
    add_token(r + 5, 6);
    expect_done(DEFAULT_B, r + 6);
    for (int seq = 6; seq < 10; seq++) begin
      add_frame(seq, r + 8, int'(seq != 8), seq % 2, int'(seq == 9), 60);
    end

    // beats: frames 0 and 1 loaded before the stall, then 2 to 5, then 6 to 9
    for (int seq = 0; seq < 6; seq++) begin
      if (seq % 3 != 0) expect_classified(seq, DEFAULT_A, seq < 2 ? r + 16 : r + 17);
      else expect_unclassified(seq, CAUSE_QFULL, DEFAULT_A, seq < 2 ? r + 16 : r + 17);
    end
    expect_classified(6, DEFAULT_B, r + 18);
    expect_classified(7, DEFAULT_B, r + 18);
    expect_unclassified(8, CAUSE_QFULL, DEFAULT_B, r + 18);
    expect_classified(9, own_action(9), r + 18);
    expect_count(1, 9, r + 8);
    finish("default_during_stall");
  endtask

  task automatic demote_and_lose();
    int r;
    int rel;
    int last;
    reset_dut();
    r = cyc + 20;
    set_cmd(r - 10, TBL_DEFAULT, OP_WRITE, DEFAULT_A);
    add_token(r - 9, 0);
    expect_done(DEFAULT_A, r - 8);

    // frame 0 alone fills the output register, frames 1 to 3 follow, then
    // groups of four every other cycle, all while the consumer is stalled
    add_frame(0, r, 1, 0, 1, 0);
    for (int seq = 1; seq < 4; seq++) add_frame(seq, r + 1, 1, seq % 2, 1, seq);
    last = 3;
    for (int group = 1; group < (REC_FIFO_DEPTH + 12) / 4; group++) begin
      rel = r + 1 + 2 * group;
      for (int k = 0; k < 4; k++) begin
        last = 4 * group + k;
        add_frame(last, rel, 1, last % 2, 1, last % RULE_MAX);
      end
    end
    stall(r, rel + 5);

    // the result fifo takes the first frames after frame 0, the record fifo
    // the demoted ones after them, and the rest is lost
    expect_classified(0, own_action(0), rel + 6);
    for (int seq = 1; seq <= RES_FIFO_DEPTH; seq++) expect_classified(seq, own_action(seq));
    for (int seq = RES_FIFO_DEPTH + 1; seq <= REC_FIFO_DEPTH; seq++) begin
      expect_unclassified(seq, CAUSE_DEMOTED, DEFAULT_A);
    end
    for (int seq = REC_FIFO_DEPTH + 1; seq <= last; seq++) expect_lost(seq);
    for (int seq = 0; seq <= RES_FIFO_DEPTH; seq++) expect_count(seq % 2, seq);

    // recovery after the queues drain
    for (int seq = last + 1; seq < last + 9; seq++) begin
      add_frame(seq, rel + 300 + (seq - last - 1) / 4, 1, seq % 2, 1, 7);
      expect_classified(seq, own_action(seq), rel + 300 + (seq - last - 1) / 4 + OUT_DELAY);
      expect_count(seq % 2, seq, rel + 300 + (seq - last - 1) / 4);
    end
    finish("demote_and_lose", rel - cyc + 400);
  endtask

  task automatic counter_tokens();
    int r;
    reset_dut();
    r = cyc + 20;

    // token between the second and third update of one group
    set_cmd(r - 6, TBL_COUNTER, OP_READ, '0, 9);
    add_token(r - 5, 2);
    for (int seq = 0; seq < 4; seq++) add_frame(seq, r, 1, seq % 2, 1, 9);
    for (int seq = 0; seq < 4; seq++) expect_classified(seq, own_action(seq), r + OUT_DELAY);
    expect_count(0, 0, r);
    expect_count(1, 1, r);
    expect_count_token(r);
    expect_count(0, 2, r);
    expect_count(1, 3, r);

    // token right after a whole group
    set_cmd(r + 2, TBL_COUNTER, OP_READ_CLEAR, '0, 9);
    add_token(r + 3, 8);
    for (int seq = 4; seq < 8; seq++) add_frame(seq, r + 6, 1, seq % 2, 1, 9);
    for (int seq = 4; seq < 8; seq++) expect_classified(seq, own_action(seq), r + 6 + OUT_DELAY);
    for (int seq = 4; seq < 8; seq++) expect_count(seq % 2, seq, r + 6);
    expect_count_token(r + 6);

    // five entries in lane 0 in one cycle, frames without a count around the token
    set_cmd(r + 8, TBL_COUNTER, OP_WRITE, '0, 9);
    add_token(r + 9, 10);
    for (int seq = 8; seq < 12; seq++) add_frame(seq, r + 14, 1, 0, 1, seq);
    add_frame(12, r + 15, 1, 1, 0);
    add_frame(13, r + 15, 0);
    for (int seq = 8; seq < 12; seq++) expect_classified(seq, own_action(seq), r + 14 + OUT_DELAY);
    expect_classified(12, '0, r + 15 + OUT_DELAY);
    expect_unclassified(13, CAUSE_QFULL, '0, r + 15 + OUT_DELAY);
    expect_count(0, 8, r + 14);
    expect_count(0, 9, r + 14);
    expect_count_token(r + 14);
    expect_count(0, 10, r + 14);
    expect_count(0, 11, r + 14);

    // token with nothing to release around it
    set_cmd(r + 18, TBL_COUNTER, OP_READ, '0, 3);
    add_token(r + 19, 14);
    expect_count_token(r + 19);
    add_frame(14, r + 24, 1, 1, 1, 3);
    expect_classified(14, own_action(14), r + 24 + OUT_DELAY);
    expect_count(1, 14, r + 24);

    // token that arrives with the group it leads
    set_cmd(r + 26, TBL_COUNTER, OP_READ, '0, 4);
    add_token(r + 28, 15);
    add_frame(15, r + 28, 1, 0, 1, 4);
    add_frame(16, r + 28, 1, 1, 1, 4);
    expect_classified(15, own_action(15), r + 28 + OUT_DELAY);
    expect_classified(16, own_action(16), r + 28 + OUT_DELAY);
    expect_count_token(r + 28);
    expect_count(0, 15, r + 28);
    expect_count(1, 16, r + 28);

    // late token, placed ahead of the group released in the next cycle
    set_cmd(r + 30, TBL_COUNTER, OP_READ, '0, 5);
    add_frame(17, r + 32, 1, 0, 1, 5);
    add_frame(18, r + 32, 1, 1, 1, 5);
    add_token(r + 33, 17);
    add_frame(19, r + 33, 1, 0, 1, 5);
    add_frame(20, r + 34, 1, 0, 1, 5);
    for (int seq = 17; seq < 21; seq++) begin
      expect_classified(seq, own_action(seq), r + (seq < 19 ? 32 : seq + 14) + OUT_DELAY);
    end
    expect_count(0, 17, r + 32);
    expect_count(1, 18, r + 32);
    expect_count(0, 19, r + 33);
    expect_count_token(r + 34);
    expect_count(0, 20, r + 34);
    finish("counter_tokens");
  endtask

  task automatic reset_in_traffic();
    int r;
    reset_dut();
    r = cyc + 20;

    // queued beats and pending results are dropped by reset
    set_cmd(r - 10, TBL_DEFAULT, OP_WRITE, DEFAULT_A);
    add_token(r - 9, 0);
    expect_done(DEFAULT_A, r - 8);
    stall(r, r + 30);
    for (int seq = 0; seq < 12; seq++) begin
      add_frame(seq, r + seq / 4, 1, seq % 2, 1, 1);
      expect_count(seq % 2, seq, r + seq / 4);
    end
    res_sched[key(r+3, 0)] = '{meta: '{valid: 1'b1, seq: 16'd12, default: '0}, default: '0};
    wait_cycle(r + 5);
    reset_dut(2);

    // a result and a release in the first cycle after reset
    r = cyc + 1;
    add_frame(0, r, 0);
    add_frame(1, r + 1, 1, 0, 0);
    if (!res_sched.exists(key(r, 0))) $fatal(1, "test bug: result not in the first cycle");
    expect_unclassified(0, CAUSE_QFULL, '0, r + OUT_DELAY);
    expect_classified(1, '0, r + 1 + OUT_DELAY);
    finish("reset_in_traffic");
  endtask


  // planned scenarios: the outcome and the presentation cycle of every frame
  // come from replaying the queue rules of the specification over the
  // release and ready schedule
  function automatic void add_planned_frame(int c, int disp);
    int kind;
    kind = int'($urandom_range(0, 19));
    if (disp == 0) begin
      add_frame(next_seq, c, 0, .cause((kind % 2 == 0) ? CAUSE_QFULL : CAUSE_AGE));
    end else begin
      add_frame(next_seq, c, 1, lane_turn, int'(kind > 3), int'($urandom_range(0, 255)),
                int'(kind != 5), .exc(exc_t'((kind == 6) ? 4'b0001 << (next_seq % 4) : 4'b0000)),
                .layer_cnt(int'($urandom_range(0, 10))));
      lane_turn = 1 - lane_turn;
    end
    next_seq++;
  endfunction

  // n releases in cycle c, at most two of them dispatched as the two lanes allow
  function automatic void release_group(int c, int n);
    int disp;
    disp = 0;
    for (int k = 0; k < n; k++) begin
      int take;
      take = int'(disp < 2 && $urandom_range(0, 9) != 0);
      add_planned_frame(c, take);
      disp += take;
    end
  endfunction

  // 64-byte frames at line rate, 25 frames every 14 cycles
  function automatic int line_rate(int c, int r);
    return ((c - r + 1) * 25) / 14 - ((c - r) * 25) / 14;
  endfunction

  // a token whose place is frame b arrives in a cycle free of lane results
  // before b is released
  function automatic int token_slot(int b, int lead = 6);
    int at;
    at = rel_of[b] - lead;
    while (res_sched.exists(key(at, 0)) || res_sched.exists(key(at, 1))) at--;
    if (at <= cyc + 1) $fatal(1, "test bug: no cycle for the token of frame %0d", b);
    return at;
  endfunction

  function automatic void add_planned_token(int b, int kind, action_t value, int at);
    if (kind == 0) set_cmd(at - 1, TBL_DEFAULT, OP_WRITE, value);
    else if (kind == 1) set_cmd(at - 1, TBL_DEFAULT, OP_READ);
    else set_cmd(at - 1, TBL_COUNTER, OP_READ_CLEAR, '0, int'($urandom_range(0, 255)));
    add_token(at, b);
    plan_tok_b.push_back(b);
    plan_tok_kind.push_back(kind);
    plan_tok_value.push_back(value);
  endfunction

  function automatic void plan(int from, int to, bit drained = 1'b1);
    int      fifo_q    [$];
    bit      fifo_cls  [$];
    int      beat      [$];
    int      res_fill;
    bit      out_valid;
    action_t dflt;
    res_fill  = 0;
    out_valid = 1'b0;
    dflt      = '0;
    for (int k = from; k <= to; k++) begin
      int rec_start;
      int res_start;
      int pushed;
      int res_pushed;
      bit ready;
      ready = !stall_sched.exists(k);
      rec_start = fifo_q.size();
      res_start = res_fill;

      // the register beat is taken, and the register loads the oldest
      // records there were at the start of the cycle
      if (out_valid && ready) begin
        foreach (beat[i]) exp_at_q[beat[i]] = k;
      end
      if (!out_valid || ready) begin
        int n;
        n = (rec_start < DESC_SLOTS) ? rec_start : DESC_SLOTS;
        out_valid = n > 0;
        beat.delete();
        for (int j = 0; j < n; j++) begin
          beat.push_back(fifo_q.pop_front());
          if (fifo_cls.pop_front()) res_fill--;
        end
      end

      // releases in sequence order
      pushed = 0;
      res_pushed = 0;
      if (rel_sched.exists(k)) begin
        foreach (rel_sched[k][i]) begin
          int     seq;
          frame_t f;
          seq = int'(rel_sched[k][i].seq);
          f   = frames[seq];
          if (plan_tok_b.size() != 0 && plan_tok_b[0] == seq) begin
            if (plan_tok_kind[0] == 0) begin
              dflt = plan_tok_value[0];
              expect_done(dflt);
            end else if (plan_tok_kind[0] == 1) begin
              expect_done(dflt);
            end else begin
              expect_count_token();
            end
            void'(plan_tok_b.pop_front());
            void'(plan_tok_kind.pop_front());
            void'(plan_tok_value.pop_front());
          end
          if (rec_start + pushed >= REC_FIFO_DEPTH) begin
            expect_lost(seq);
          end else begin
            bit cls;
            cls = f.rec.dispatched && res_start + res_pushed < RES_FIFO_DEPTH;
            if (cls) begin
              expect_classified(seq, (f.res.rule_hit && f.res.action_valid) ? f.res.action : dflt);
              if (f.res.rule_hit) expect_count(int'(f.rec.lane), seq, k);
              res_pushed++;
            end else begin
              expect_unclassified(seq, f.rec.dispatched ? CAUSE_DEMOTED : f.rec.cause, dflt);
            end
            fifo_q.push_back(exp_at_q.size() - 1);
            fifo_cls.push_back(cls);
            pushed++;
          end
        end
      end
      res_fill += res_pushed;
    end
    if (plan_tok_b.size() != 0) $fatal(1, "test bug: token after the last frame");
    if (drained && (fifo_q.size() != 0 || out_valid)) begin
      $fatal(1, "test bug: plan ends before the store drains");
    end
  endfunction

  // presentation cycle of the frames released from cycle from up to cycle to,
  // as the plan gives it, against t + 72
  function automatic void expect_on_time(int from, int to, string text);
    int checked;
    checked = 0;
    foreach (exp_desc_q[i]) begin
      int rel;
      rel = rel_of[int'(exp_desc_q[i].seq)];
      if (rel >= from && rel <= to) begin
        checked++;
        if (exp_at_q[i] != rel + OUT_DELAY) begin
          fail($sformatf(
               "%s: seq %0d released in %0d is planned for cycle %0d",
               text,
               exp_desc_q[i].seq,
               rel,
               exp_at_q[i]
               ));
        end
      end
    end
    if (checked == 0) fail($sformatf("%s: no frame in cycles %0d to %0d", text, from, to));
  endfunction

  // every fill level of the store meets a push of one to four records, in a
  // stall whose last cycle pushes and whose first ready cycle releases again
  task automatic handover_levels();
    int r;
    int c;
    int fills[$];
    reset_dut();
    res_lead = 20;
    r = cyc + 30;
    c = r;
    for (int fill = 0; fill < FILL_COVER; fill++) fills.push_back(fill);
    for (int fill = REC_FIFO_DEPTH - 4; fill <= REC_FIFO_DEPTH; fill++) fills.push_back(fill);
    foreach (fills[f]) begin
      for (int n = 1; n <= SEG_NUM; n++) begin
        int push_at;
        if (fills[f] > FILL_COVER && n < SEG_NUM) continue;

        // four frames fill the register, the store then fills behind it
        release_group(c, 4);
        for (int left = fills[f], at = c + 1; left > 0; left -= 4, at++) begin
          release_group(at, (left < 4) ? left : 4);
        end
        push_at = c + 1 + (fills[f] + 3) / 4;
        if (push_at < c + 2) push_at = c + 2;
        stall(c + 2, push_at);
        release_group(push_at, n);
        for (int at = push_at + 1; at < push_at + 9; at++) release_group(at, 2);
        c = push_at + 30 + fills[f] / 2;
      end
    end
    plan(r, c + 20);
    finish("handover_levels", c - cyc + 100);
    res_lead = RES_LEAD;
  endtask

  // short and long stalls at 64-byte line rate, then t + 72 again
  task automatic line_rate_stall();
    int r;
    int c;
    int short_at;
    int long_at;
    int long_end;
    reset_dut();
    res_lead = 20;
    r = cyc + 30;
    c = r;
    short_at = -1;
    long_at = -1;
    while (next_seq < 2000) begin
      if (short_at < 0 && next_seq >= 200) begin
        short_at = c;
        stall(c, c + 3);
      end
      if (long_at < 0 && next_seq >= 600) begin
        long_at = c;
        stall(c, c + 299);
      end
      release_group(c, line_rate(c, r));
      c++;
    end
    long_end = long_at + 300;
    plan(r, c + 400);
    expect_on_time(short_at + 4 + 10, long_at - 3, "after the short stall");
    expect_on_time(long_end + 300, c, "after the long stall");
    finish("line_rate_stall", c - cyc + 400);
    res_lead = RES_LEAD;
  endtask

  // the longest stall without loss at 64-byte line rate, and how long
  // demotion goes on after it
  task automatic stall_recovery();
    int r;
    int c;
    int stall_at;
    int stall_end;
    reset_dut();
    res_lead = 20;
    r = cyc + 30;
    c = r;
    stall_at = r + 60;
    stall_end = stall_at + (REC_FIFO_DEPTH * 14) / 25;
    stall(stall_at, stall_end - 1);
    while (c < stall_end + 1000) begin
      release_group(c, line_rate(c, r));
      c++;
    end
    plan(r, c + 400);
    expect_on_time(c - 200, c, "after the stall");
    last_demoted = 0;
    finish("stall_recovery", c - cyc + 400);
    $display("  stall of %0d cycles: %0d frames lost, demotion ends %0d cycles after it",
             stall_end - stall_at, ev_seen.lost, last_demoted - stall_end);
    res_lead = RES_LEAD;
  endtask

  // four releases a cycle into a full stall, one beat taken, then the stall
  // goes on: the frames lost are those that find the store full
  task automatic loss_sequence();
    int r;
    int one;
    reset_dut();
    res_lead = 20;
    r = cyc + 30;
    one = r + 2 + (REC_FIFO_DEPTH + 3) / 4 + 8;
    stall(r + 2, one - 1);
    stall(one + 1, one + 20);
    for (int c = r; c < one + 40; c++) release_group(c, 4);
    plan(r, one + 40 + REC_FIFO_DEPTH / 4 + 20);
    finish("loss_sequence", one - cyc + 40 + REC_FIFO_DEPTH / 4 + 100);
    res_lead = RES_LEAD;
  endtask

  // reset while the store drains a full ram body with the consumer ready:
  // nothing from before reset is presented
  task automatic reset_mid_drain();
    for (int delay = 0; delay < 4; delay++) begin
      int r;
      reset_dut();
      res_lead = 20;
      r = cyc + 30;
      for (int c = r; c < r + 100; c++) release_group(c, 4);
      stall(r + 2, r + 100);
      plan(r, r + 100 + delay, 1'b0);
      wait_cycle(r + 101 + delay);
      res_lead = RES_LEAD;
      reset_dut(2);

      r = cyc + 1;
      add_frame(0, r, 0);
      add_frame(1, r + 1, 1, 0, 1, 3);
      expect_unclassified(0, CAUSE_QFULL, '0, r + OUT_DELAY);
      expect_classified(1, own_action(1), r + 1 + OUT_DELAY);
      expect_count(0, 1, r + 1);
      finish($sformatf("reset_mid_drain %0d", delay));
    end
  endtask

  // default writes and a counter read-and-clear complete while a stall holds
  // hundreds of records, and held frames keep the default of their release
  task automatic tokens_long_stall();
    int r;
    int c;
    int prev;
    int places[5] = '{200, 330, 420, 500, 640};
    int kinds[5] = '{0, 2, 0, 1, 0};
    action_t values[5] = '{DEFAULT_A, '0, DEFAULT_B, '0, DEFAULT_C};
    reset_dut();
    res_lead = 20;
    r = cyc + 30;
    c = r;
    stall(r + 40, r + 439);
    while (next_seq < 1200) begin
      release_group(c, line_rate(c, r));
      c++;
    end

    // one command in flight, so each token comes after the one before it
    prev = -1;
    foreach (places[i]) begin
      int b;
      int at;
      b  = places[i];
      at = token_slot(b);
      while (prev >= 0 && at <= rel_of[prev] + 2) begin
        b += 4;
        at = token_slot(b);
      end
      add_planned_token(b, kinds[i], values[i], at);
      prev = b;
    end
    plan(r, c + 400);
    finish("tokens_long_stall", c - cyc + 400);
    res_lead = RES_LEAD;
  endtask

  // random releases, stalls and tokens; long stalls reach the loss bound
  task automatic random_traffic(int seed, int total, bit long_stalls);
    int r;
    int c;
    int ready_run;
    int tok_next;
    int pend_b;
    int tokens;
    int last_rel;

    reset_dut();
    void'($urandom(seed));
    res_lead = 20;
    r = cyc + 30;
    c = r;
    ready_run = 0;

    // releases at 1.8 frames a cycle on average
    while (next_seq < total) begin
      int n;
      n = int'($urandom_range(0, 9));
      n = (n < 1) ? 0 : (n < 3) ? 1 : (n < 7) ? 2 : (n < 9) ? 3 : 4;
      for (int k = 0; k < n && next_seq < total; k++) begin
        add_planned_frame(c, int'($urandom_range(0, 9) != 0));
      end
      if (ready_run == 0) begin
        ready_run = int'($urandom_range(1, 60));
        if ($urandom_range(0, 3) == 0) begin
          ready_run = -int'($urandom_range(1, 80));
          if (long_stalls && $urandom_range(0, 3) == 0) ready_run = -int'($urandom_range(200, 700));
        end
      end
      if (ready_run < 0) stall(c, c);
      if (ready_run > 0) ready_run--;
      else ready_run++;
      c++;
    end
    last_rel = c;

    // tokens, one in flight, each arriving before its place is released
    pend_b   = -1;
    tokens   = 0;
    tok_next = 150;
    while (tok_next < total - 10) begin
      int b;
      int at;
      int kind;
      b  = tok_next;
      at = token_slot(b, 6 + int'($urandom_range(0, 10)));
      if (pend_b >= 0 && at <= rel_of[pend_b] + 2) begin
        tok_next += 20;
        continue;
      end
      kind = int'($urandom_range(0, 2));
      add_planned_token(b, kind, action_t'({$urandom(), $urandom()}), at);
      pend_b = b;
      tokens++;
      tok_next += 40 + int'($urandom_range(0, 200));
    end

    plan(r, last_rel + 1200);
    $display("  seed %0d: %0d frames, %0d classified, %0d demoted, %0d lost, %0d tokens", seed,
             total, ev_exp.classified, ev_exp.demoted, ev_exp.lost, tokens);
    finish($sformatf("random_traffic seed %0d", seed), last_rel - cyc + 1200);
    res_lead = RES_LEAD;
  endtask

  // every pair of push and pop numbers, and every low fill level with a push
  task automatic store_cover();
    int missing;
    missing = 0;
    for (int push = 0; push <= SEG_NUM; push++) begin
      for (int pop = 0; pop <= SEG_NUM; pop++) begin
        if (!seen_push_pop.exists(push * 8 + pop)) begin
          missing++;
          $display("  not seen: push %0d with pop %0d", push, pop);
        end
      end
    end
    for (int fill = 0; fill < FILL_COVER; fill++) begin
      for (int push = 1; push <= SEG_NUM; push++) begin
        if (!seen_fill_push.exists(fill * 8 + push)) begin
          missing++;
          $display("  not seen: push %0d at fill level %0d", push, fill);
        end
      end
    end
    if (missing != 0) fail($sformatf("%0d store cover points missed", missing));
    $display("%-28s %s", "store_cover", (missing == 0) ? "checked" : "FAILED");
  endtask

  initial begin
    cyc = 0;
    res_lead = RES_LEAD;
    rst_n = 1'b0;
    rst_until = 1 << 30;
    errors = 0;
    errors_reported = 0;
    beats = 0;
    rst_prev = 1'b1;
    tvalid_prev = 1'b0;
    cmd = '0;
    cmd_data = '0;
    ev_seen = '{default: 0};
    ev_exp = '{default: 0};
    lane_next = '{default: 0};
    next_seq = 0;
    lane_turn = 0;
    rst_until = 4;
    wait_cycle(5);

    groups_of_four();
    default_split();
    default_during_stall();
    demote_and_lose();
    counter_tokens();
    reset_in_traffic();
    handover_levels();
    line_rate_stall();
    loss_sequence();
    stall_recovery();
    reset_mid_drain();
    tokens_long_stall();
    random_traffic(1, 3000, 1'b0);
    random_traffic(2, 3000, 1'b0);
    random_traffic(3, 6000, 1'b1);
    store_cover();

    if (errors == 0) $display("PASS gec_out unit test, %0d beats", beats);
    else $display("FAIL gec_out unit test, %0d errors", errors);
    $finish;
  end

endmodule
