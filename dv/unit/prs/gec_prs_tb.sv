module gec_prs_tb;
  import gec_pkg::*;

  parameter int STAGE_NUM = STAGE_MAX;

  localparam int LAST_POINT = 3 * STAGE_NUM - 2;
  localparam int ERR_PRINT_MAX = 30;

  // microcode indices of the test program
  localparam int UC_ETH = 0;
  localparam int UC_IPV4 = 1;
  localparam int UC_UDP = 2;
  localparam int UC_VLAN = 3;
  localparam int UC_LOOP = 4;
  localparam int UC_EXT = 5;
  localparam int UC_MPLS = 6;
  localparam int UC_SHIFT = 7;
  localparam int UC_BIG = 8;
  localparam int UC_PAD = 9;
  localparam int UC_LOOP_ALT = 10;
  localparam int UC_RAW = 11;

  typedef struct packed {
    logic                       tok;
    seq_t                       seq;
    logic [LAYER_CNT_W-1:0]     cnt;
    layer_off_t [STAGE_MAX-1:0] off;
    exc_t                       exc;
    logic [CONT_NUM-1:0][31:0]  cont;
    logic [CONT_NUM-1:0]        cont_valid;
  } exp_t;

  typedef enum int {
    LOOP_OLD,
    LOOP_UCODE_NEW,
    LOOP_JUMP_NEW,
    LOOP_START_NEW,
    LOOP_FALLBACK
  } loop_e;

  typedef struct {
    table_e             table_id;
    op_e                op;
    int                 addr;
    logic [UCODE_W-1:0] data;
    bit                 traffic;
    loop_e              old_variant;
    loop_e              new_variant;
    bit                 check;
    logic [UCODE_W-1:0] expected;
    bit                 probe;
  } step_t;

  logic                                                       clk;
  logic                                                       rst_n;
  int                                                         cyc;

  lane_in_t     [  LANE_NUM-1:0]                              lane_in;
  logic         [  LANE_NUM-1:0][    WIN_W-1:0]               lane_window;
  uc_idx_t      [  LANE_NUM-1:0][STAGE_NUM-1:0]               uc_idx;
  ucode_t       [  LANE_NUM-1:0][STAGE_NUM-1:0]               uc_word;
  logic         [  LANE_NUM-1:0][STAGE_NUM-1:0][JT_KEY_W-1:0] jt_key;
  logic         [  LANE_NUM-1:0][STAGE_NUM-1:0]               jt_hit;
  uc_idx_t      [  LANE_NUM-1:0][STAGE_NUM-1:0]               jt_next;
  uc_idx_t      [  LANE_NUM-1:0]                              start_idx;
  lane_meta_t   [  LANE_NUM-1:0]                              meta;
  logic         [  LANE_NUM-1:0][ CONT_NUM-1:0][  CONT_W-1:0] cont;
  logic         [  LANE_NUM-1:0][ CONT_NUM-1:0]               cont_valid;
  cmd_t                                                       cmd;
  logic         [CMD_DATA_W-1:0]                              cmd_data;
  logic                                                       cmd_done;
  logic         [   UCODE_W-1:0]                              cmd_rdata;

  exp_t                                                       exp_q       [LANE_NUM] [$];
  int                                                         exp_cyc_q   [LANE_NUM] [$];
  string                                                      exp_name_q  [LANE_NUM] [$];
  int                                                         errors;
  int                                                         checked;
  int                                                         next_seq;
  int                                                         done_cycle;
  byte unsigned                                               fb          [       $];
  step_t                                                      steps       [       $];
  string                                                      pend_name_q [       $];
  exp_t                                                       pend_exp_q  [       $];
  int                                                         pend_lane_q [       $];
  bit                                                         pend_same_q [       $];
  logic         [     WIN_W-1:0]                              pend_win_q  [       $];
  int                                                         pend_len_q  [       $];

  gec_ptb #(
      .STAGE_NUM(STAGE_NUM),
      .JT_NUM   (JT_MAX),
      .UC_NUM   (UC_MAX)
  ) u_ptb (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_lane_in  (lane_in),
      .i_uc_idx   (uc_idx),
      .o_uc_word  (uc_word),
      .i_jt_key   (jt_key),
      .o_jt_hit   (jt_hit),
      .o_jt_next  (jt_next),
      .o_start_idx(start_idx),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (cmd_done),
      .o_cmd_rdata(cmd_rdata)
  );

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
    gec_prs #(
        .STAGE_NUM(STAGE_NUM)
    ) u_prs (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_in        (lane_in[lane]),
        .i_window    (lane_window[lane]),
        .o_uc_idx    (uc_idx[lane]),
        .i_uc_word   (uc_word[lane]),
        .o_jt_key    (jt_key[lane]),
        .i_jt_hit    (jt_hit[lane]),
        .i_jt_next   (jt_next[lane]),
        .i_start_idx (start_idx[lane]),
        .o_meta      (meta[lane]),
        .o_cont      (cont[lane]),
        .o_cont_valid(cont_valid[lane])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if (!rst_n) cyc <= 0;
    else cyc <= cyc + 1;
  end

  // table entries, bit positions as in the entry format tables
  function automatic logic [12:0] field(input int cont_idx, input int off, input int bytes);
    field = '0;
    field[3:0] = 4'(cont_idx);
    field[9:4] = 6'(off);
    field[11:10] = 2'(bytes - 1);
    field[12] = 1'b1;
  endfunction

  function automatic logic [UCODE_W-1:0] ucode(
      input int state, input bit last, input int key_off_hi, input int key_mask_hi,
      input int key_off_lo, input int key_mask_lo, input int len_off, input int len_mask,
      input int len_shift, input int len_scale, input int len_bias, input logic [12:0] f0,
      input logic [12:0] f1, input logic [12:0] f2, input logic [12:0] f3);
    ucode = '0;
    ucode[12:0] = f0;
    ucode[25:13] = f1;
    ucode[38:26] = f2;
    ucode[51:39] = f3;
    ucode[59:52] = 8'(len_bias);
    ucode[63:60] = 4'(len_scale);
    ucode[66:64] = 3'(len_shift);
    ucode[74:67] = 8'(len_mask);
    ucode[80:75] = 6'(len_off);
    ucode[88:81] = 8'(key_mask_lo);
    ucode[94:89] = 6'(key_off_lo);
    ucode[102:95] = 8'(key_mask_hi);
    ucode[108:103] = 6'(key_off_hi);
    ucode[109] = last;
    ucode[117:110] = 8'(state);
    ucode[118] = 1'b1;
  endfunction

  function automatic logic [UCODE_W-1:0] jump(input int state, input int value, input int mask,
                                              input int next, input bit valid = 1'b1);
    jump = '0;
    jump[15:0] = 16'(value);
    jump[23:16] = 8'(state);
    jump[47:24] = 24'(mask);
    jump[53:48] = 6'(next);
    jump[54] = valid;
  endfunction

  // frame bytes
  function automatic void eth(input int ethertype);
    byte unsigned hdr[14] = '{
        8'h00,
        8'h11,
        8'h22,
        8'h33,
        8'h44,
        8'h55,
        8'h66,
        8'h77,
        8'h88,
        8'h99,
        8'haa,
        8'hbb,
        8'h00,
        8'h00
    };
    hdr[12] = 8'(ethertype >> 8);
    hdr[13] = 8'(ethertype);
    fb.delete();
    foreach (hdr[i]) fb.push_back(hdr[i]);
  endfunction

  function automatic void put_bytes(input logic [31:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) fb.push_back(8'(value >> (8 * i)));
  endfunction

  function automatic void ipv4(input int ihl, input int proto);
    put_bytes(32'h4000_002e | (32'(ihl) << 24), 4);
    put_bytes(32'h1234_0000, 4);
    put_bytes(32'h4000_0000 | (32'(proto) << 16), 4);
    put_bytes(32'hc0a8_0101, 4);
    put_bytes(32'hc0a8_0102, 4);
    for (int i = 5; i < ihl; i++) put_bytes(32'h0101_0101, 4);
  endfunction

  function automatic void udp();
    put_bytes(32'h04d2_162e, 4);
    put_bytes(32'h001a_0000, 4);
  endfunction

  // pad bytes carry their own offset
  function automatic void pad_to(input int length);
    while (fb.size() < length) fb.push_back(8'(fb.size()));
  endfunction

  function automatic exp_t exp_new();
    exp_new = '0;
    exp_new.seq = 16'(next_seq);
  endfunction

  function automatic void set_cont(inout exp_t e, input int k, input logic [31:0] value);
    e.cont[k] = value;
    e.cont_valid[k] = 1'b1;
  endfunction

  function automatic void set_layers(inout exp_t e, input int cnt, input int off0 = 0,
                                     input int off1 = 0, input int off2 = 0, input int off3 = 0,
                                     input int off4 = 0);
    e.cnt = 4'(cnt);
    e.off = '0;
    e.off[0] = 8'(off0);
    e.off[1] = 8'(off1);
    e.off[2] = 8'(off2);
    e.off[3] = 8'(off3);
    e.off[4] = 8'(off4);
  endfunction

  function automatic void eth_conts(inout exp_t e, input int ethertype);
    set_cont(e, 0, 32'h0011_2233);
    set_cont(e, 1, 32'h0000_4455);
    set_cont(e, 2, 32'(ethertype));
  endfunction

  function automatic void ipv4_conts(inout exp_t e, input bit dst_fits = 1'b1);
    set_cont(e, 3, 32'hc0a8_0101);
    if (dst_fits) set_cont(e, 4, 32'hc0a8_0102);
    set_cont(e, 5, 32'h0000_0011);
  endfunction

  function automatic void udp_conts(inout exp_t e);
    set_cont(e, 6, 32'h04d2_162e);
    set_cont(e, 7, 32'h0000_001a);
  endfunction

  // driving, one call per lane and cycle
  task automatic next_cycle();
    @(negedge clk);
    lane_in = '0;
    for (int l = 0; l < LANE_NUM; l++) begin
      for (int w = 0; w < WIN_W / 32; w++) lane_window[l][32*w+:32] = $urandom();
    end
  endtask

  task automatic put_frame(input int lane, input string name, input exp_t e,
                           input logic [WIN_W-1:0] window, input int length);
    lane_in[lane].valid = 1'b1;
    lane_in[lane].tok = 1'b0;
    lane_in[lane].seq = 16'(next_seq);
    lane_in[lane].cap_len = 9'((length > WIN_BYTES) ? WIN_BYTES : length);
    lane_in[lane].longer = (length > WIN_BYTES);
    // bytes past the frame stay random
    for (int k = 0; k < WIN_BYTES && k < length; k++) lane_window[lane][8*k+:8] = window[8*k+:8];
    e.seq = 16'(next_seq);
    exp_q[lane].push_back(e);
    exp_cyc_q[lane].push_back(cyc + PRS_LAT);
    exp_name_q[lane].push_back(name);
    next_seq++;
  endtask

  function automatic logic [WIN_W-1:0] fb_window();
    fb_window = '0;
    for (int k = 0; k < WIN_BYTES && k < fb.size(); k++) fb_window[8*k+:8] = fb[k];
  endfunction

  task automatic put_token();
    exp_t e = '0;
    e.tok = 1'b1;
    e.seq = 16'(next_seq);
    for (int l = 0; l < LANE_NUM; l++) begin
      lane_in[l].valid = 1'b0;
      lane_in[l].tok   = 1'b1;
      lane_in[l].seq   = 16'(next_seq);
      exp_q[l].push_back(e);
      exp_cyc_q[l].push_back(cyc + PRS_LAT);
      exp_name_q[l].push_back("token");
    end
  endtask

  // directed frames are queued, then sent one a cycle
  function automatic void send(input string name, input exp_t e, input int lane = 0,
                               input bit same_cycle = 1'b0);
    pend_name_q.push_back(name);
    pend_exp_q.push_back(e);
    pend_lane_q.push_back(lane);
    pend_same_q.push_back(same_cycle);
    pend_win_q.push_back(fb_window());
    pend_len_q.push_back(fb.size());
  endfunction

  task automatic send_pending();
    while (pend_name_q.size() != 0) begin
      if (!pend_same_q[0]) next_cycle();
      put_frame(pend_lane_q[0], pend_name_q[0], pend_exp_q[0], pend_win_q[0], pend_len_q[0]);
      void'(pend_name_q.pop_front());
      void'(pend_exp_q.pop_front());
      void'(pend_lane_q.pop_front());
      void'(pend_same_q.pop_front());
      void'(pend_win_q.pop_front());
      void'(pend_len_q.pop_front());
    end
    for (int i = 0; i < PRS_LAT + 2; i++) next_cycle();
  endtask

  // output check
  always @(negedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < LANE_NUM; l++) begin
        if (meta[l].valid || meta[l].tok) begin
          if (exp_q[l].size() == 0) begin
            error($sformatf("lane %0d cycle %0d: unexpected output seq %0d", l, cyc, meta[l].seq));
          end else begin
            check_one(l, exp_q[l].pop_front(), exp_cyc_q[l].pop_front(), exp_name_q[l].pop_front());
          end
        end else if (exp_cyc_q[l].size() != 0 && exp_cyc_q[l][0] <= cyc) begin
          error($sformatf(
                "lane %0d cycle %0d: %s seq %0d missing", l, cyc, exp_name_q[l][0], exp_q[l][0].seq
                ));
          void'(exp_q[l].pop_front());
          void'(exp_cyc_q[l].pop_front());
          void'(exp_name_q[l].pop_front());
        end
      end
      if (cmd_done) done_cycle = cyc;
    end
  end

  task automatic check_one(input int l, input exp_t e, input int at, input string name);
    string where = $sformatf("lane %0d cycle %0d %s seq %0d", l, cyc, name, e.seq);
    checked++;
    if (at != cyc) error($sformatf("%s: expected in cycle %0d", where, at));
    if (meta[l].tok != e.tok || meta[l].valid != !e.tok) begin
      error($sformatf("%s: valid %0d tok %0d", where, meta[l].valid, meta[l].tok));
    end
    if (meta[l].seq != e.seq) error($sformatf("%s: seq %0d", where, meta[l].seq));
    if (!e.tok) begin
      if (meta[l].layer_cnt != e.cnt) begin
        error($sformatf("%s: layer_cnt %0d, expected %0d", where, meta[l].layer_cnt, e.cnt));
      end
      if (meta[l].layer_off != e.off) begin
        error($sformatf("%s: layer_off %h, expected %h", where, meta[l].layer_off, e.off));
      end
      if (meta[l].exc != e.exc) begin
        error($sformatf("%s: exc %b, expected %b", where, meta[l].exc, e.exc));
      end
      if (cont_valid[l] != e.cont_valid) begin
        error($sformatf("%s: cont_valid %h, expected %h", where, cont_valid[l], e.cont_valid));
      end
      for (int k = 0; k < CONT_NUM; k++) begin
        if (e.cont_valid[k] && cont[l][k] != e.cont[k]) begin
          error($sformatf("%s: cont[%0d] %h, expected %h", where, k, cont[l][k], e.cont[k]));
        end
      end
    end
  endtask

  function automatic void error(input string text);
    errors++;
    if (errors <= ERR_PRINT_MAX) $display("ERROR %s", text);
  endfunction

  // table command through the lanes, optionally with a frame in every slot
  task automatic table_cmd(input table_e table_id, input op_e op, input int addr,
                           input logic [UCODE_W-1:0] data, output logic [UCODE_W-1:0] rdata,
                           input bit traffic = 1'b0, input loop_e old_variant = LOOP_OLD,
                           input loop_e new_variant = LOOP_OLD);
    int token_cycle;
    next_cycle();
    cmd.table_id = table_id;
    cmd.op = op;
    cmd.addr = 12'(addr);
    cmd_data = '0;
    cmd_data[UCODE_W-1:0] = data;
    done_cycle = -1;
    if (traffic) begin
      for (int i = 0; i < PRS_LAT + 4; i++) begin
        for (int l = 0; l < LANE_NUM; l++) loop_frame(l, old_variant);
        next_cycle();
      end
    end else begin
      next_cycle();
    end
    put_token();
    token_cycle = cyc;
    for (int i = 0; i < PRS_LAT + 4; i++) begin
      next_cycle();
      if (traffic) begin
        for (int l = 0; l < LANE_NUM; l++) loop_frame(l, new_variant);
      end
    end
    if (done_cycle != token_cycle + LAST_POINT + 1) begin
      error($sformatf(
            "command %s: done in cycle %0d, expected %0d",
            table_id.name(),
            done_cycle,
            token_cycle + LAST_POINT + 1
            ));
    end
    rdata = cmd_rdata;
  endtask

  // microcode rewrites back to back under random traffic
  task automatic soak(input int count);
    loop_e state = LOOP_OLD;
    loop_e target;
    int token_cycle;
    int gap;
    for (int i = 0; i < count; i++) begin
      target = (state == LOOP_OLD) ? LOOP_UCODE_NEW : LOOP_OLD;
      next_cycle();
      cmd.table_id = TBL_UCODE;
      cmd.op = OP_WRITE;
      cmd.addr = 12'(UC_LOOP);
      cmd_data = '0;
      if (target == LOOP_OLD) begin
        cmd_data[UCODE_W-1:0] = ucode(5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, field(10, 0, 1), '0, '0, '0);
      end else begin
        cmd_data[UCODE_W-1:0] = ucode(5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 6, field(9, 0, 1), '0, '0, '0);
      end
      done_cycle = -1;
      // the token reaches the lanes four or more cycles after the command
      gap = 4 + $urandom_range(0, 2);
      for (int g = 0; g < gap; g++) begin
        random_traffic(state);
        next_cycle();
      end
      put_token();
      token_cycle = cyc;
      while (done_cycle < 0) begin
        next_cycle();
        random_traffic(target);
      end
      if (done_cycle != token_cycle + LAST_POINT + 1) begin
        error($sformatf(
              "soak command %0d: done in cycle %0d, expected %0d",
              i,
              done_cycle,
              token_cycle + LAST_POINT + 1
              ));
      end
      state = target;
    end
    for (int i = 0; i < PRS_LAT + 2; i++) next_cycle();
  endtask

  // reset with frames in flight and a write pending, then a frame in the first cycle after it
  task automatic reset_in_traffic();
    exp_t e;
    next_cycle();
    cmd.table_id = TBL_UCODE;
    cmd.op = OP_WRITE;
    cmd.addr = 12'(UC_LOOP);
    cmd_data = '0;
    cmd_data[UCODE_W-1:0] = ucode(5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 6, field(9, 0, 1), '0, '0, '0);
    done_cycle = -1;
    for (int i = 0; i < 12; i++) begin
      random_traffic(LOOP_OLD);
      next_cycle();
    end
    put_token();
    // reset arrives while the write is still pending
    for (int i = 0; i < (LAST_POINT - 1) / 2; i++) begin
      next_cycle();
      random_traffic(LOOP_UCODE_NEW);
    end
    next_cycle();
    rst_n = 1'b0;
    for (int l = 0; l < LANE_NUM; l++) begin
      exp_q[l].delete();
      exp_cyc_q[l].delete();
      exp_name_q[l].delete();
    end
    next_cycle();
    next_cycle();
    rst_n = 1'b1;
    // every table reads empty, so the frame parses no layer
    e = exp_new();
    eth('h0800);
    ipv4(5, 17);
    udp();
    pad_to(64);
    put_frame(1, "first cycle after reset", e, fb_window(), fb.size());
    for (int i = 0; i < PRS_LAT + 4; i++) next_cycle();
    if (done_cycle >= 0) error($sformatf("command done in cycle %0d after reset", done_cycle));
  endtask

  task automatic random_traffic(input loop_e variant);
    for (int l = 0; l < LANE_NUM; l++) begin
      if ($urandom_range(0, 3) != 0) loop_frame(l, variant);
    end
  endtask

  function automatic void add_cmd(input table_e table_id, input op_e op, input int addr,
                                  input logic [UCODE_W-1:0] data, input bit traffic = 1'b0,
                                  input loop_e old_variant = LOOP_OLD,
                                  input loop_e new_variant = LOOP_OLD, input bit check = 1'b0,
                                  input logic [UCODE_W-1:0] expected = '0, input bit probe = 1'b0);
    step_t step;
    step.table_id = table_id;
    step.op = op;
    step.addr = addr;
    step.data = data;
    step.traffic = traffic;
    step.old_variant = old_variant;
    step.new_variant = new_variant;
    step.check = check;
    step.expected = expected;
    step.probe = probe;
    steps.push_back(step);
  endfunction

  function automatic void write_entry(input table_e table_id, input int addr,
                                      input logic [UCODE_W-1:0] data);
    add_cmd(table_id, OP_WRITE, addr, data);
  endfunction

  function automatic void read_check(input table_e table_id, input int addr,
                                     input logic [UCODE_W-1:0] expected);
    add_cmd(table_id, OP_READ, addr, '0, 1'b0, LOOP_OLD, LOOP_OLD, 1'b1, expected);
  endfunction

  task automatic run_cmds();
    logic [UCODE_W-1:0] rdata;
    while (steps.size() != 0) begin
      step_t step = steps.pop_front();
      table_cmd(step.table_id, step.op, step.addr, step.data, rdata, step.traffic, step.old_variant,
                step.new_variant);
      if (step.check && rdata != step.expected) begin
        error($sformatf(
              "%s %s[%0d]: read data %h, expected %h",
              step.op.name(),
              step.table_id.name(),
              step.addr,
              rdata,
              step.expected
              ));
      end
      if (step.probe) begin
        empty_probe("invalid start word");
        send_pending();
      end
    end
  endtask

  // Ethernet 0x88b5 frame of 120 bytes that loops until the last stage
  function automatic exp_t loop_exp(input loop_e variant);
    exp_t e = exp_new();
    int off[STAGE_MAX];
    int layers = STAGE_NUM;
    for (int k = 0; k < STAGE_MAX; k++) off[k] = 0;
    case (variant)
      LOOP_OLD: begin
        for (int k = 1; k < layers; k++) off[k] = 14 + 4 * (k - 1);
        eth_conts(e, 'h88b5);
        if (layers > 1) set_cont(e, 10, 32'(off[layers-1]));
      end
      LOOP_UCODE_NEW: begin
        for (int k = 1; k < layers; k++) off[k] = 14 + 6 * (k - 1);
        eth_conts(e, 'h88b5);
        if (layers > 1) set_cont(e, 9, 32'(off[layers-1]));
      end
      LOOP_JUMP_NEW: begin
        for (int k = 1; k < layers; k++) off[k] = (k == 1) ? 14 : 18 + 6 * (k - 2);
        eth_conts(e, 'h88b5);
        if (layers > 1) set_cont(e, 10, 32'd14);
        if (layers > 2) set_cont(e, 9, 32'(off[layers-1]));
      end
      LOOP_START_NEW: begin
        for (int k = 0; k < layers; k++) off[k] = 4 * k;
        set_cont(e, 10, 32'(frame_byte(off[layers-1])));
      end
      default: begin
        // entry 21 takes over from the invalidated entry 3
        eth_conts(e, 'h88b5);
        if (layers > 1) begin
          layers = 2;
          off[1] = 14;
          set_cont(e, 6, 32'h0e0f_1011);
          set_cont(e, 7, 32'h0000_1213);
        end
      end
    endcase
    e.cnt = 4'(layers);
    for (int k = 0; k < STAGE_MAX; k++) e.off[k] = 8'(off[k]);
    e.exc.layers = (variant != LOOP_FALLBACK) || (STAGE_NUM == 1);
    return e;
  endfunction

  function automatic int frame_byte(input int k);
    eth('h88b5);
    pad_to(120);
    return int'(fb[k]);
  endfunction

  task automatic loop_frame(input int lane, input loop_e variant);
    exp_t e = loop_exp(variant);
    eth('h88b5);
    pad_to(120);
    put_frame(lane, $sformatf("loop %s", variant.name()), e, fb_window(), fb.size());
  endtask

  // test program
  function automatic void program_tables();
    write_entry(TBL_UCODE, UC_ETH, ucode(
                1,
                0,
                12,
                'hff,
                13,
                'hff,
                0,
                0,
                0,
                0,
                14,
                field(
                    0, 0, 4
                ),
                field(
                    1, 4, 2
                ),
                field(
                    2, 12, 2
                ),
                '0
                ));
    write_entry(
        TBL_UCODE, UC_IPV4, ucode(
        2, 0, 0, 0, 9, 'hff, 0, 'h0f, 0, 4, 0, field(3, 12, 4), field(4, 16, 4), field(5, 9, 1), '0
        ));
    write_entry(TBL_UCODE, UC_UDP, ucode(
                3, 1, 0, 0, 0, 0, 0, 0, 0, 0, 8, field(6, 0, 4), field(7, 4, 2), '0, '0));
    write_entry(TBL_UCODE, UC_VLAN, ucode(
                1, 0, 2, 'hff, 3, 'hff, 0, 0, 0, 0, 4, field(8, 0, 2), '0, '0, '0));
    write_entry(TBL_UCODE, UC_LOOP, ucode(
                5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, field(10, 0, 1), '0, '0, '0));
    write_entry(TBL_UCODE, UC_EXT, ucode(
                6, 0, 0, 0, 0, 'hff, 1, 'hff, 0, 8, 8, field(11, 0, 2), '0, '0, '0));
    write_entry(TBL_UCODE, UC_MPLS, ucode(
                7, 0, 2, 'h01, 4, 'hf0, 0, 0, 0, 0, 4, field(12, 0, 3), '0, '0, '0));
    write_entry(TBL_UCODE, UC_SHIFT, ucode(
                8,
                1,
                0,
                0,
                0,
                0,
                0,
                'hf0,
                4,
                2,
                2,
                field(
                    13, 0, 4
                ),
                field(
                    13, 1, 1
                ),
                field(
                    14, 2, 2
                ),
                field(
                    14, 60, 4)
                ));
    write_entry(TBL_UCODE, UC_BIG, ucode(
                9, 0, 0, 0, 0, 0, 0, 0, 0, 0, 200, field(9, 0, 4), field(15, 60, 4), '0, '0));
    write_entry(TBL_UCODE, UC_PAD, ucode(10, 0, 0, 0, 0, 0, 0, 'hff, 0, 1, 0, '0, '0, '0, '0));
    write_entry(TBL_UCODE, UC_LOOP_ALT, ucode(
                11, 0, 0, 0, 0, 0, 0, 0, 0, 0, 6, field(9, 0, 1), '0, '0, '0));
    write_entry(TBL_UCODE, UC_RAW, ucode(
                5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, field(10, 0, 1), '0, '0, '0));

    write_entry(TBL_JUMP, 0, jump(1, 'h0800, 'hffffff, UC_IPV4));
    write_entry(TBL_JUMP, 1, jump(1, 'h8100, 'hffffff, UC_VLAN));
    write_entry(TBL_JUMP, 2, jump(2, 'h0011, 'hffffff, UC_UDP));
    write_entry(TBL_JUMP, 3, jump(1, 'h88b5, 'hffffff, UC_LOOP));
    write_entry(TBL_JUMP, 4, jump(5, 'h0000, 'hffffff, UC_LOOP));
    write_entry(TBL_JUMP, 5, jump(1, 'h88b7, 'hffffff, UC_EXT));
    write_entry(TBL_JUMP, 6, jump(6, 'h0011, 'hffffff, UC_UDP));
    write_entry(TBL_JUMP, 7, jump(1, 'h8847, 'hffffff, UC_MPLS));
    write_entry(TBL_JUMP, 9, jump(1, 'h88b8, 'hffffff, UC_SHIFT));
    write_entry(TBL_JUMP, 10, jump(1, 'h88b6, 'hffffff, UC_BIG));
    write_entry(TBL_JUMP, 11, jump(9, 'h0000, 'hffffff, UC_BIG));
    write_entry(TBL_JUMP, 12, jump(6, 'h002b, 'hffffff, UC_EXT));
    write_entry(TBL_JUMP, 13, jump(7, 'h0140, 'hffffff, UC_IPV4));
    write_entry(TBL_JUMP, 14, jump(7, 'h0000, 'hffffff, UC_MPLS));
    write_entry(TBL_JUMP, 15, jump(11, 'h0000, 'hffffff, UC_LOOP_ALT));
    write_entry(TBL_JUMP, 16, jump(1, 'h88b9, 'hffffff, UC_PAD));
    write_entry(TBL_JUMP, 17, jump(10, 'h0000, 'hffffff, UC_LOOP));
    // masked entry below entry 0 in priority, catches 0x08xx
    write_entry(TBL_JUMP, 20, jump(1, 'h0800, 'hffff00, UC_LOOP));
    // same key as entry 3 but lower priority, never selected
    write_entry(TBL_JUMP, 21, jump(1, 'h88b5, 'hffffff, UC_UDP));
  endfunction

  // directed frames, results worked out by hand
  function automatic void directed();
    exp_t e;

    // Ethernet, IPv4, UDP
    eth('h0800);
    ipv4(5, 17);
    udp();
    pad_to(64);
    e = exp_new();
    set_layers(e, 3, 0, 14, 34);
    eth_conts(e, 'h0800);
    ipv4_conts(e);
    udp_conts(e);
    send("eth ipv4 udp", e, 0);

    // same frame in lane 1, VLAN tagged
    eth('h8100);
    put_bytes(32'h2064_0800, 4);
    ipv4(5, 17);
    udp();
    pad_to(68);
    e = exp_new();
    if (STAGE_NUM >= 4) begin
      set_layers(e, 4, 0, 14, 18, 38);
      udp_conts(e);
    end else begin
      set_layers(e, 3, 0, 14, 18);
      e.exc.layers = 1'b1;
    end
    eth_conts(e, 'h8100);
    set_cont(e, 8, 32'h0000_2064);
    ipv4_conts(e);
    send("eth vlan ipv4 udp", e, 1);

    // truncated inside IPv4, destination field cut
    eth('h0800);
    ipv4(5, 17);
    fb = fb[0:29];
    e  = exp_new();
    set_layers(e, 2, 0, 14);
    eth_conts(e, 'h0800);
    ipv4_conts(e, 1'b0);
    e.exc.trunc = 1'b1;
    send("truncated ipv4", e, 0);

    // zero length wins over the cut destination field
    eth('h0800);
    ipv4(0, 17);
    fb = fb[0:29];
    e  = exp_new();
    set_layers(e, 2, 0, 14);
    eth_conts(e, 'h0800);
    ipv4_conts(e, 1'b0);
    e.exc.zero_len = 1'b1;
    send("zero length", e, 1);

    // protocol byte out of range comes before zero length
    eth('h0800);
    ipv4(0, 17);
    fb = fb[0:19];
    e  = exp_new();
    set_layers(e, 2, 0, 14);
    eth_conts(e, 'h0800);
    e.exc.trunc = 1'b1;
    send("key byte cut", e, 0);

    // jump miss ends normally
    eth('h1234);
    pad_to(64);
    e = exp_new();
    set_layers(e, 1, 0);
    eth_conts(e, 'h1234);
    send("jump miss", e, 1);

    // too many layers through the masked entry
    eth('h0806);
    pad_to(120);
    e = loop_exp(LOOP_OLD);
    e.cont[2] = 32'h0000_0806;
    send("masked loop", e, 0);

    // IPv6 extension header style length, scale 8 and bias 8
    eth('h88b7);
    put_bytes(32'h2b01_0000, 4);
    for (int i = 0; i < 3; i++) put_bytes(32'h0, 4);
    put_bytes(32'h1100_0000, 4);
    put_bytes(32'h0, 4);
    udp();
    pad_to(80);
    e = exp_new();
    if (STAGE_NUM >= 4) begin
      set_layers(e, 4, 0, 14, 30, 38);
      set_cont(e, 11, 32'h0000_1100);
      udp_conts(e);
    end else begin
      set_layers(e, 3, 0, 14, 30);
      set_cont(e, 11, 32'h0000_1100);
      e.exc.layers = 1'b1;
    end
    eth_conts(e, 'h88b7);
    send("extension headers", e, 1);

    // two MPLS labels, key from bottom of stack and the next nibble
    eth('h8847);
    put_bytes(32'h0012_3040, 4);
    put_bytes(32'h0045_6140, 4);
    ipv4(5, 17);
    udp();
    pad_to(80);
    e = exp_new();
    if (STAGE_NUM >= 5) begin
      set_layers(e, 5, 0, 14, 18, 22, 42);
      udp_conts(e);
      ipv4_conts(e);
    end else if (STAGE_NUM >= 3) begin
      set_layers(e, 3, 0, 14, 18);
      e.exc.layers = 1'b1;
    end
    eth_conts(e, 'h8847);
    set_cont(e, 12, 32'h0000_4561);
    if (STAGE_NUM >= 3) send("mpls", e, 0);

    // masked and shifted length, later field wins, cut field loses
    eth('h88b8);
    put_bytes(32'h3501_0203, 4);
    pad_to(64);
    e = exp_new();
    set_layers(e, 2, 0, 14);
    eth_conts(e, 'h88b8);
    set_cont(e, 13, 32'h0000_0001);
    set_cont(e, 14, 32'h0000_0203);
    e.exc.trunc = 1'b1;
    send("field priority, cut", e, 1);

    eth('h88b8);
    put_bytes(32'h3501_0203, 4);
    pad_to(100);
    e = exp_new();
    set_layers(e, 2, 0, 14);
    eth_conts(e, 'h88b8);
    set_cont(e, 13, 32'h0000_0001);
    set_cont(e, 14, 32'h4a4b_4c4d);
    send("field priority", e, 0);

    // header past the window of a longer frame
    eth('h88b6);
    pad_to(600);
    e = exp_new();
    set_layers(e, 3, 0, 14, 214);
    eth_conts(e, 'h88b6);
    set_cont(e, 9, 32'hd6d7_d8d9);
    set_cont(e, 15, 32'h4a4b_4c4d);
    e.exc.overrun = 1'b1;
    send("window overrun", e, 1);

    // same stack in a 240-byte frame
    eth('h88b6);
    pad_to(240);
    e.exc = '0;
    e.exc.trunc = 1'b1;
    send("header past the frame", e, 0);

    // a layer that starts at byte 256 reports offset 0
    eth('h88b9);
    fb.push_back(8'd242);
    pad_to(300);
    e = exp_new();
    set_layers(e, 3, 0, 14, 0);
    eth_conts(e, 'h88b9);
    e.exc.overrun = 1'b1;
    send("layer at byte 256", e, 1);

    eth('h88b9);
    fb.push_back(8'd242);
    pad_to(256);
    e.exc = '0;
    e.exc.trunc = 1'b1;
    send("layer at byte 256, short frame", e, 0);

    // both lanes in one cycle
    eth('h1234);
    pad_to(64);
    e = exp_new();
    set_layers(e, 1, 0);
    eth_conts(e, 'h1234);
    send("pair lane 0", e, 0);
    send("pair lane 1", e, 1, 1'b1);
  endfunction

  // empty tables before programming, invalid start word after it
  function automatic void empty_probe(input string name);
    exp_t e = exp_new();
    eth('h0800);
    ipv4(5, 17);
    udp();
    pad_to(64);
    send(name, e, 0);
  endfunction

  initial begin
    errors = 0;
    checked = 0;
    next_seq = 0;
    rst_n = 1'b0;
    lane_in = '0;
    lane_window = '0;
    cmd = '0;
    cmd_data = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    empty_probe("empty tables");
    send_pending();

    program_tables();
    run_cmds();

    // the hand results assume at least three stages
    if (STAGE_NUM >= 3) directed();
    send_pending();

    add_cmd(TBL_START, OP_WRITE, 0, UCODE_W'(63), 1'b0, LOOP_OLD, LOOP_OLD, 1'b1, UCODE_W'(63),
            1'b1);
    read_check(TBL_START, 0, UCODE_W'(63));
    write_entry(TBL_START, 0, UCODE_W'(UC_ETH));

    // reads, invalid entries read zero
    read_check(TBL_UCODE, UC_LOOP, ucode(
               5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, field(10, 0, 1), '0, '0, '0));
    read_check(TBL_JUMP, 20, jump(1, 'h0800, 'hffff00, UC_LOOP));
    read_check(TBL_UCODE, 40, '0);
    read_check(TBL_JUMP, 100, '0);
    add_cmd(TBL_JUMP, OP_WRITE, 30, jump(1, 'h1234, 'hffffff, UC_UDP, 1'b0), 1'b0, LOOP_OLD,
            LOOP_OLD, 1'b1, '0);
    read_check(TBL_JUMP, 30, '0);

    // writes with a frame in every slot of both lanes
    add_cmd(TBL_UCODE, OP_WRITE, UC_LOOP, ucode(
            5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 6, field(9, 0, 1), '0, '0, '0), 1'b1, LOOP_OLD,
            LOOP_UCODE_NEW);
    write_entry(TBL_UCODE, UC_LOOP, ucode(
                5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, field(10, 0, 1), '0, '0, '0));
    add_cmd(TBL_JUMP, OP_WRITE, 4, jump(5, 'h0000, 'hffffff, UC_LOOP_ALT), 1'b1, LOOP_OLD,
            LOOP_JUMP_NEW, 1'b1, jump(5, 'h0000, 'hffffff, UC_LOOP_ALT));
    write_entry(TBL_JUMP, 4, jump(5, 'h0000, 'hffffff, UC_LOOP));
    add_cmd(TBL_START, OP_WRITE, 0, UCODE_W'(UC_RAW), 1'b1, LOOP_OLD, LOOP_START_NEW);
    add_cmd(TBL_START, OP_WRITE, 0, UCODE_W'(UC_ETH), 1'b1, LOOP_START_NEW, LOOP_OLD);
    add_cmd(TBL_JUMP, OP_WRITE, 3, jump(1, 'h88b5, 'hffffff, UC_LOOP, 1'b0), 1'b1, LOOP_OLD,
            LOOP_FALLBACK, 1'b1, '0);
    add_cmd(TBL_JUMP, OP_READ, 3, '0, 1'b1, LOOP_FALLBACK, LOOP_FALLBACK, 1'b1, '0);
    add_cmd(TBL_JUMP, OP_WRITE, 3, jump(1, 'h88b5, 'hffffff, UC_LOOP), 1'b1, LOOP_FALLBACK,
            LOOP_OLD);
    add_cmd(TBL_UCODE, OP_READ, UC_LOOP, '0, 1'b1, LOOP_OLD, LOOP_OLD, 1'b1, ucode(
            5, 0, 0, 0, 0, 0, 0, 0, 0, 0, 4, field(10, 0, 1), '0, '0, '0));
    run_cmds();
    soak(40);
    reset_in_traffic();

    for (int i = 0; i < PRS_LAT + 4; i++) next_cycle();
    for (int l = 0; l < LANE_NUM; l++) begin
      if (exp_q[l].size() != 0) begin
        error($sformatf("lane %0d: %0d results missing", l, exp_q[l].size()));
      end
    end
    $display("%0d results checked, %0d errors", checked, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
