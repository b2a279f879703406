module gec_ing_tb;
  import gec_pkg::*;

  parameter int TEST = 0;

  localparam int HQ_NUM = (TEST == 1) ? 64 : HQ_DEPTH;
  localparam int CYCLES = 500;
  localparam int RESET_END = 5;

  typedef struct {
    bit valid;
    bit sop;
    bit eop;
    int empty;
    bit err;
    int handle;
    int fid;
    int idx;
  } seg_t;

  typedef struct {
    bit valid;
    bit tok;
    int seq;
    int cap_len;
    bit longer;
    int fid;
  } lane_t;

  typedef struct {
    bit     valid;
    int     seq;
    int     handle;
    int     length;
    bit     mac_err;
    bit     oversize;
    bit     dispatched;
    bit     lane;
    cause_e cause;
  } rel_t;

  typedef struct {
    int frames_in;
    int bypass_qfull;
    int bypass_age;
    int discard;
    int bus_error;
  } ev_t;

  logic                                  clk;
  logic                                  rst_n;
  logic     [ SEG_NUM-1:0]               seg_valid;
  logic     [ SEG_NUM-1:0][   SEG_W-1:0] seg_data;
  logic     [ SEG_NUM-1:0]               seg_sop;
  logic     [ SEG_NUM-1:0]               seg_eop;
  logic     [ SEG_NUM-1:0][ EMPTY_W-1:0] seg_empty;
  logic     [ SEG_NUM-1:0]               seg_err;
  logic     [ SEG_NUM-1:0][HANDLE_W-1:0] seg_handle;
  logic                                  tok_req;
  lane_in_t [LANE_NUM-1:0]               lane_in;
  logic     [LANE_NUM-1:0][   WIN_W-1:0] lane_window;
  logic     [ SEG_NUM-1:0]               rel_valid;
  rec_t     [ SEG_NUM-1:0]               rel_rec;
  ing_ev_t                               ev;

  seg_t                                  sched       [CYCLES] [ SEG_NUM];
  bit                                    reset_low   [CYCLES];
  bit                                    tok_at      [CYCLES];
  lane_t                                 exp_lane    [CYCLES] [LANE_NUM];
  rel_t                                  exp_rel     [CYCLES] [ SEG_NUM];
  ev_t                                   ev_sum      [     2];
  ev_t                                   ev_exp      [     2];
  int                                    errors;
  int                                    expected;
  int                                    matched;

  gec_ing #(
      .HQ_NUM(HQ_NUM)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_seg_valid  (seg_valid),
      .i_seg_data   (seg_data),
      .i_seg_sop    (seg_sop),
      .i_seg_eop    (seg_eop),
      .i_seg_empty  (seg_empty),
      .i_seg_err    (seg_err),
      .i_seg_handle (seg_handle),
      .i_tok_req    (tok_req),
      .o_lane_in    (lane_in),
      .o_lane_window(lane_window),
      .o_rel_valid  (rel_valid),
      .o_rel_rec    (rel_rec),
      .o_ev         (ev)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic [7:0] frame_byte(int fid, int pos);
    return 8'((fid * 37 + pos * 5 + 11) ^ (pos >> 8));
  endfunction

  // stimulus helpers
  task automatic put(int c, int k, int fid, int idx, bit sop, bit eop, int empty, bit err,
                     int handle);
    sched[c][k] = '{1'b1, sop, eop, empty, err, handle, fid, idx};
  endtask

  task automatic burst(int c, int k, int fid, int handle, int nseg, int empty, bit with_eop);
    for (int i = 0; i < nseg; i++) begin
      put(c + (k + i) / SEG_NUM, (k + i) % SEG_NUM, fid, i, i == 0, with_eop && i == nseg - 1,
          (i == nseg - 1) ? empty : 0, 1'b0, handle);
    end
  endtask

  task automatic expect_frame(int c, int lane, int seq, int cap_len, bit longer, int fid);
    exp_lane[c][lane] = '{1'b1, 1'b0, seq, cap_len, longer, fid};
    expected++;
  endtask

  task automatic expect_token(int c, int seq);
    for (int l = 0; l < LANE_NUM; l++) exp_lane[c][l] = '{1'b0, 1'b1, seq, 0, 1'b0, 0};
    expected++;
  endtask

  task automatic expect_release(int c, int slot, int seq, int handle, int length, bit mac_err,
                                bit oversize, bit dispatched, bit lane, cause_e cause);
    exp_rel[c][slot] = '{1'b1, seq, handle, length, mac_err, oversize, dispatched, lane, cause};
    expected++;
  endtask

  task automatic fail(string what);
    errors++;
    $display("FAIL: %s", what);
  endtask

  // scenarios for the full-size queue
  task automatic build_main();
    int empties[SEG_NUM] = '{0, 4, 31, 0};
    int lengths[SEG_NUM] = '{64, 60, 33, 64};
    int m;

    for (int c = 0; c < RESET_END; c++) reset_low[c] = 1'b1;

    // four frames in one cycle, each with sop and eop in one segment
    for (int k = 0; k < SEG_NUM; k++) begin
      burst(10, k, k, 'h100 + k, 1, empties[k], 1'b1);
      expect_frame(15 + k / 2, k % 2, k, lengths[k], 1'b0, k);
      expect_release(80, k, k, 'h100 + k, lengths[k], 1'b0, 1'b0, 1'b1, k[0], CAUSE_NONE);
    end

    // long frame with gaps, then a frame in the segment after its eop
    put(20, 2, 4, 0, 1'b1, 1'b0, 0, 1'b0, 'h200);
    put(20, 3, 4, 1, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(22, 1, 4, 2, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(22, 3, 4, 3, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(23, 0, 4, 4, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(23, 1, 4, 5, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(23, 2, 4, 6, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(25, 2, 4, 7, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(25, 3, 4, 8, 1'b0, 1'b0, 0, 1'b0, 'h200);
    put(26, 0, 4, 9, 1'b0, 1'b1, 10, 1'b0, 'h200);
    put(26, 1, 5, 0, 1'b1, 1'b1, 0, 1'b0, 'h201);
    expect_frame(27, 0, 4, 256, 1'b1, 4);
    expect_frame(31, 0, 5, 64, 1'b0, 5);
    expect_release(92, 0, 4, 'h200, 630, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);
    expect_release(96, 0, 5, 'h201, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    // sop inside a frame, a discarded segment, a mac error
    put(40, 0, 6, 0, 1'b1, 1'b0, 0, 1'b0, 'h300);
    put(40, 1, 7, 0, 1'b1, 1'b1, 0, 1'b0, 'h301);
    put(43, 2, 99, 0, 1'b0, 1'b0, 0, 1'b0, 'h3ff);
    put(45, 3, 8, 0, 1'b1, 1'b0, 0, 1'b0, 'h302);
    put(46, 0, 9, 0, 1'b1, 1'b1, 20, 1'b0, 'h303);
    put(48, 0, 10, 0, 1'b1, 1'b0, 0, 1'b0, 'h304);
    put(48, 1, 10, 1, 1'b0, 1'b1, 0, 1'b1, 'h304);
    expect_frame(45, 0, 6, 64, 1'b0, 6);
    expect_frame(45, 1, 7, 64, 1'b0, 7);
    expect_frame(51, 0, 8, 64, 1'b0, 8);
    expect_frame(51, 1, 9, 44, 1'b0, 9);
    expect_frame(53, 0, 10, 128, 1'b0, 10);
    expect_release(110, 0, 6, 'h300, 64, 1'b1, 1'b0, 1'b1, 1'b0, CAUSE_NONE);
    expect_release(110, 1, 7, 'h301, 64, 1'b0, 1'b0, 1'b1, 1'b1, CAUSE_NONE);
    expect_release(116, 0, 8, 'h302, 64, 1'b1, 1'b0, 1'b1, 1'b0, CAUSE_NONE);
    expect_release(116, 1, 9, 'h303, 44, 1'b0, 1'b0, 1'b1, 1'b1, CAUSE_NONE);
    expect_release(118, 0, 10, 'h304, 128, 1'b1, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    // token after a frame that is not yet ready, then a frame behind it
    put(60, 0, 11, 0, 1'b1, 1'b1, 0, 1'b0, 'h400);
    put(61, 0, 12, 0, 1'b1, 1'b1, 0, 1'b0, 'h401);
    tok_at[61] = 1'b1;
    expect_frame(65, 0, 11, 64, 1'b0, 11);
    expect_token(66, 12);
    expect_frame(67, 0, 12, 64, 1'b0, 12);
    expect_release(130, 0, 11, 'h400, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);
    expect_release(131, 0, 12, 'h401, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    // token into an empty queue, a frame in its request cycle
    tok_at[71] = 1'b1;
    put(71, 2, 13, 0, 1'b1, 1'b1, 0, 1'b0, 'h402);
    expect_token(74, 13);
    expect_frame(76, 0, 13, 64, 1'b0, 13);
    expect_release(141, 0, 13, 'h402, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    // token behind four frames of one cycle, a ready frame waits behind it
    for (int k = 0; k < SEG_NUM; k++) begin
      put(80, k, 14 + k, 0, 1'b1, 1'b1, 0, 1'b0, 'h410 + k);
      expect_frame(85 + k / 2, k % 2, 14 + k, 64, 1'b0, 14 + k);
      expect_release(150, k, 14 + k, 'h410 + k, 64, 1'b0, 1'b0, 1'b1, k[0], CAUSE_NONE);
    end
    put(81, 0, 18, 0, 1'b1, 1'b1, 0, 1'b0, 'h414);
    tok_at[81] = 1'b1;
    expect_token(87, 18);
    expect_frame(88, 0, 18, 64, 1'b0, 18);
    expect_release(151, 0, 18, 'h414, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    // oversize frame at the full bus rate
    burst(100, 0, 19, 'h500, 152, 0, 1'b1);
    expect_frame(105, 0, 19, 256, 1'b1, 19);
    expect_release(170, 0, 19, 'h500, MAX_FRAME_LEN, 1'b0, 1'b1, 1'b1, 1'b0, CAUSE_NONE);

    // release before eop: segments up to bus cycle t + 66 are counted
    burst(140, 0, 20, 'h501, 12, 0, 1'b0);
    for (int i = 0; i < 6; i++) put(150 + 10 * i, 0, 20, 12 + i, 1'b0, 1'b0, 0, 1'b0, 'h501);
    put(206, 0, 20, 18, 1'b0, 1'b0, 0, 1'b0, 'h501);
    put(207, 0, 20, 19, 1'b0, 1'b0, 0, 1'b0, 'h501);
    put(220, 0, 20, 20, 1'b0, 1'b1, 0, 1'b0, 'h501);
    put(220, 1, 21, 0, 1'b1, 1'b1, 0, 1'b0, 'h502);
    expect_frame(145, 0, 20, 256, 1'b1, 20);
    expect_frame(225, 0, 21, 64, 1'b0, 21);
    expect_release(210, 0, 20, 'h501, 19 * 64, 1'b0, 1'b1, 1'b1, 1'b0, CAUSE_NONE);
    expect_release(290, 0, 21, 'h502, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    // queue full: four frames a cycle against two dispatches a cycle
    m = 0;
    for (int j = 0; j < 15; j++) begin
      for (int k = 0; k < SEG_NUM; k++) begin
        int seq;
        bit queued;
        seq    = 22 + 4 * j + k;
        queued = j < 13 || k < 2;
        burst(300 + j, k, seq, 'h600 + 4 * j + k, 1, 0, 1'b1);
        if (queued) begin
          expect_frame(305 + m / 2, m % 2, seq, 64, 1'b0, seq);
          expect_release(370 + j, k, seq, 'h600 + 4 * j + k, 64, 1'b0, 1'b0, 1'b1, m[0],
                         CAUSE_NONE);
          m++;
        end else begin
          expect_release(370 + j, k, seq, 'h600 + 4 * j + k, 64, 1'b0, 1'b0, 1'b0, 1'b0,
                         CAUSE_QFULL);
        end
      end
    end

    // reset in mid-frame, then its tail, a new frame and a stray segment
    burst(400, 0, 82, 'h700, 12, 0, 1'b0);
    reset_low[402] = 1'b1;
    reset_low[403] = 1'b1;
    put(404, 0, 82, 12, 1'b0, 1'b0, 0, 1'b0, 'h700);
    put(404, 1, 82, 13, 1'b0, 1'b1, 0, 1'b0, 'h700);
    put(404, 2, 1000, 0, 1'b1, 1'b1, 0, 1'b0, 'h701);
    put(404, 3, 1001, 0, 1'b0, 1'b0, 0, 1'b0, 'h702);
    expect_frame(409, 0, 0, 64, 1'b0, 1000);
    expect_release(474, 0, 0, 'h701, 64, 1'b0, 1'b0, 1'b1, 1'b0, CAUSE_NONE);

    ev_exp[0] = '{83, 4, 0, 1, 2};
    ev_exp[1] = '{1, 0, 0, 3, 0};
  endtask

  // age limit, reachable only with a queue deeper than 32 entries
  task automatic build_age();
    for (int c = 0; c < RESET_END; c++) reset_low[c] = 1'b1;
    for (int j = 0; j < 29; j++) begin
      for (int k = 0; k < SEG_NUM; k++) begin
        int m;
        m = 4 * j + k;
        burst(10 + j, k, m, 'h800 + m, 1, 0, 1'b1);
        if (m <= 93) begin
          expect_frame(15 + m / 2, m % 2, m, 64, 1'b0, m);
          expect_release(80 + j, k, m, 'h800 + m, 64, 1'b0, 1'b0, 1'b1, m[0], CAUSE_NONE);
        end else begin
          expect_release(80 + j, k, m, 'h800 + m, 64, 1'b0, 1'b0, 1'b0, 1'b0, CAUSE_AGE);
        end
      end
    end
    ev_exp[0] = '{116, 0, 22, 0, 0};
    ev_exp[1] = '{0, 0, 0, 0, 0};
  endtask

  task automatic drive(int c);
    rst_n   = !reset_low[c];
    tok_req = tok_at[c];
    for (int k = 0; k < SEG_NUM; k++) begin
      seg_valid[k]  = sched[c][k].valid;
      seg_sop[k]    = sched[c][k].sop;
      seg_eop[k]    = sched[c][k].eop;
      seg_empty[k]  = sched[c][k].eop ? EMPTY_W'(sched[c][k].empty) : EMPTY_W'($urandom);
      seg_err[k]    = sched[c][k].eop ? sched[c][k].err : 1'($urandom);
      seg_handle[k] = sched[c][k].sop ? HANDLE_W'(sched[c][k].handle) : HANDLE_W'($urandom);
      for (int j = 0; j < SEG_BYTES; j++) begin
        seg_data[k][8*j+:8] = sched[c][k].valid ?
            frame_byte(sched[c][k].fid, sched[c][k].idx * SEG_BYTES + j) : 8'($urandom);
      end
    end
  endtask

  task automatic check(int c);
    int phase;
    for (int l = 0; l < LANE_NUM; l++) begin
      lane_t e;
      e = exp_lane[c][l];
      if (lane_in[l].valid !== e.valid || lane_in[l].tok !== e.tok) begin
        fail($sformatf(
             "cycle %0d lane %0d: valid %b tok %b, expected %b %b",
             c,
             l,
             lane_in[l].valid,
             lane_in[l].tok,
             e.valid,
             e.tok
             ));
      end else if (e.tok && 32'(lane_in[l].seq) != e.seq) begin
        fail($sformatf(
             "cycle %0d lane %0d: token seq %0d, expected %0d", c, l, lane_in[l].seq, e.seq));
      end else if (e.tok) begin
        if (l == 0) matched++;
      end else if (e.valid) begin
        matched++;
        if (32'(lane_in[l].seq) != e.seq || 32'(lane_in[l].cap_len) != e.cap_len
            || lane_in[l].longer !== e.longer) begin
          fail($sformatf(
               "cycle %0d lane %0d: seq %0d cap %0d longer %b, expected %0d %0d %b",
               c,
               l,
               lane_in[l].seq,
               lane_in[l].cap_len,
               lane_in[l].longer,
               e.seq,
               e.cap_len,
               e.longer
               ));
        end
        for (int j = 0; j < e.cap_len; j++) begin
          if (lane_window[l][8*j+:8] !== frame_byte(e.fid, j)) begin
            fail($sformatf("cycle %0d lane %0d: window byte %0d", c, l, j));
            break;
          end
        end
      end
    end

    for (int s = 0; s < SEG_NUM; s++) begin
      rel_t e;
      e = exp_rel[c][s];
      if (rel_valid[s] !== e.valid) begin
        fail($sformatf(
             "cycle %0d release slot %0d: valid %b, expected %b", c, s, rel_valid[s], e.valid));
      end else if (e.valid) begin
        matched++;
        if (32'(rel_rec[s].seq) != e.seq || 32'(rel_rec[s].handle) != e.handle
            || 32'(rel_rec[s].length) != e.length || rel_rec[s].mac_err !== e.mac_err
            || rel_rec[s].oversize !== e.oversize || rel_rec[s].dispatched !== e.dispatched
            || (e.dispatched && rel_rec[s].lane !== e.lane) || rel_rec[s].cause !== e.cause) begin
          fail($sformatf(
               {
                 "cycle %0d release slot %0d: seq %0d handle %h len %0d err %b ovs %b ",
                 "disp %b lane %b cause %0d, expected %0d %h %0d %b %b %b %b %0d"
               },
               c,
               s,
               rel_rec[s].seq,
               rel_rec[s].handle,
               rel_rec[s].length,
               rel_rec[s].mac_err,
               rel_rec[s].oversize,
               rel_rec[s].dispatched,
               rel_rec[s].lane,
               rel_rec[s].cause,
               e.seq,
               e.handle,
               e.length,
               e.mac_err,
               e.oversize,
               e.dispatched,
               e.lane,
               e.cause
               ));
        end
      end
    end

    phase = (TEST == 0 && c > 403) ? 1 : 0;
    ev_sum[phase].frames_in += int'(ev.frames_in);
    ev_sum[phase].bypass_qfull += int'(ev.bypass_qfull);
    ev_sum[phase].bypass_age += int'(ev.bypass_age);
    ev_sum[phase].discard += int'(ev.discard);
    ev_sum[phase].bus_error += int'(ev.bus_error);
  endtask


  // random legal traffic with tokens and one reset, checked against rules from the bus
  localparam int RANDOM_CYCLES = 6000;
  localparam int RANDOM_RESET = 3000;
  localparam int FRAME_MAX = 32768;

  int f_handle[FRAME_MAX];
  int f_length[FRAME_MAX];
  int f_time[FRAME_MAX];
  int f_cap_len[FRAME_MAX];
  bit f_longer[FRAME_MAX];
  bit f_mac_err[FRAME_MAX];
  int f_lane[FRAME_MAX];

  task automatic run_random();
    int next_seq;
    int next_rel;
    int last_lane_seq;
    int floor_seq;
    bit in_frame;
    int cur_seq;
    int cur_fid;
    int seg_idx;
    int seg_total;
    int sop_cycle;
    bit tok_pending;
    int tok_seq;
    int tok_cycle;
    int load;
    bit short_frames;
    int tokens;
    int discard_exp[2];
    int frames_exp[2];
    int qfull_seen;
    int age_seen;
    ev_t sum[2];

    next_seq      = 0;
    next_rel      = 0;
    last_lane_seq = -1;
    floor_seq     = 0;
    in_frame      = 1'b0;
    cur_seq       = 0;
    cur_fid       = 0;
    seg_idx       = 0;
    seg_total     = 0;
    sop_cycle     = 0;
    tok_pending   = 1'b0;
    tok_seq       = 0;
    tok_cycle     = 0;
    load          = 90;
    short_frames  = 1'b0;
    tokens        = 0;
    discard_exp   = '{0, 0};
    frames_exp    = '{0, 0};
    qfull_seen    = 0;
    age_seen      = 0;
    sum[0]        = '{0, 0, 0, 0, 0};
    sum[1]        = '{0, 0, 0, 0, 0};

    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      int epoch;
      bit in_reset;
      epoch    = (c >= RANDOM_RESET) ? 1 : 0;
      in_reset = c < RESET_END || c == RANDOM_RESET || c == RANDOM_RESET + 1;
      if (c % 250 == 0) begin
        load         = 40 + 10 * int'($urandom_range(0, 6));
        short_frames = $urandom_range(0, 2) == 0;
      end

      // outputs of this cycle
      if (c >= RESET_END + 1) begin
        if (lane_in[0].tok || lane_in[1].tok) begin
          if (!(lane_in[0].tok && lane_in[1].tok && !lane_in[0].valid && !lane_in[1].valid))
            fail($sformatf("cycle %0d: token not alone on both lanes", c));
          else if (!tok_pending || 32'(lane_in[0].seq) != tok_seq || c < tok_cycle + 3)
            fail($sformatf(
                 "cycle %0d: token seq %0d, expected %0d requested in %0d",
                 c,
                 lane_in[0].seq,
                 tok_seq,
                 tok_cycle
                 ));
          else if (last_lane_seq >= tok_seq)
            fail($sformatf("cycle %0d: frame %0d went before the token", c, last_lane_seq));
          tok_pending = 1'b0;
          floor_seq   = tok_seq;
          tokens++;
        end
        for (int l = 0; l < LANE_NUM; l++) begin
          if (lane_in[l].valid) begin
            int q;
            q = int'(lane_in[l].seq);
            if (q >= next_seq || q <= last_lane_seq || q < floor_seq) begin
              fail($sformatf("cycle %0d lane %0d: seq %0d out of order", c, l, q));
            end else if (c < f_time[q] + 5 || c > f_time[q] + 28) begin
              fail($sformatf("cycle %0d lane %0d: seq %0d with t %0d", c, l, q, f_time[q]));
            end else if (32'(lane_in[l].cap_len) != f_cap_len[q]
                         || lane_in[l].longer !== f_longer[q]) begin
              fail($sformatf("cycle %0d lane %0d: seq %0d cap %0d", c, l, q, lane_in[l].cap_len));
            end else begin
              for (int j = 0; j < f_cap_len[q]; j++) begin
                if (lane_window[l][8*j+:8] !== frame_byte(f_handle[q], j)) begin
                  fail($sformatf("cycle %0d lane %0d: seq %0d window byte %0d", c, l, q, j));
                  break;
                end
              end
            end
            if (l == 1 && !lane_in[0].valid) fail($sformatf("cycle %0d: lane 1 alone", c));
            last_lane_seq = q;
            f_lane[q] = l;
            matched++;
          end
        end
        if ((rel_valid & (rel_valid + SEG_NUM'(1))) != '0) fail($sformatf("cycle %0d: gaps", c));
        for (int i = 0; i < SEG_NUM; i++) begin
          if (rel_valid[i]) begin
            int q;
            bit length_ok;
            bit outcome_ok;
            q = next_rel;
            next_rel++;
            matched++;
            length_ok = rel_rec[i].oversize == (f_length[q] > MAX_FRAME_LEN);
            length_ok &= 32'(rel_rec[i].length) == ((f_length[q] > MAX_FRAME_LEN) ?
                MAX_FRAME_LEN : f_length[q]);
            outcome_ok = (f_lane[q] >= 0) ?
                rel_rec[i].dispatched && 32'(rel_rec[i].lane) == f_lane[q]
                && rel_rec[i].cause == CAUSE_NONE :
                !rel_rec[i].dispatched
                && (rel_rec[i].cause == CAUSE_QFULL || rel_rec[i].cause == CAUSE_AGE);
            if (32'(rel_rec[i].seq) != q || c != f_time[q] + RELEASE_OFFSET
                || 32'(rel_rec[i].handle) != f_handle[q] || !length_ok
                || rel_rec[i].mac_err !== f_mac_err[q] || !outcome_ok) begin
              fail($sformatf(
                   "cycle %0d slot %0d: release of seq %0d (t %0d len %0d lane %0d): %p",
                   c,
                   i,
                   q,
                   f_time[q],
                   f_length[q],
                   f_lane[q],
                   rel_rec[i]
                   ));
            end
            if (rel_rec[i].cause == CAUSE_QFULL && epoch == 1) qfull_seen++;
            if (rel_rec[i].cause == CAUSE_AGE && epoch == 1) age_seen++;
          end
        end
        if ((c < RANDOM_RESET || c > RANDOM_RESET + 2) && next_rel < next_seq
            && f_time[next_rel] >= 0 && c > f_time[next_rel] + RELEASE_OFFSET)
          fail($sformatf("cycle %0d: seq %0d missed its release", c, next_rel));
        if (c != RANDOM_RESET + 1) begin
          int e;
          e = (c > RANDOM_RESET) ? 1 : 0;
          sum[e].frames_in += int'(ev.frames_in);
          sum[e].bypass_qfull += int'(ev.bypass_qfull);
          sum[e].bypass_age += int'(ev.bypass_age);
          sum[e].discard += int'(ev.discard);
          sum[e].bus_error += int'(ev.bus_error);
        end
      end

      // restart the model at the end of reset
      if (c == RANDOM_RESET + 2) begin
        next_seq      = 0;
        next_rel      = 0;
        last_lane_seq = -1;
        floor_seq     = 0;
        tok_pending   = 1'b0;
      end

      // bus segments of this cycle
      rst_n     = !in_reset;
      tok_req   = 1'b0;
      seg_valid = '0;
      seg_sop   = '0;
      seg_eop   = '0;
      for (int k = 0; k < SEG_NUM; k++) begin
        bit send;
        seg_empty[k]  = EMPTY_W'($urandom);
        seg_err[k]    = 1'($urandom);
        seg_handle[k] = HANDLE_W'($urandom);
        for (int j = 0; j < SEG_BYTES; j++) seg_data[k][8*j+:8] = 8'($urandom);
        if (!in_frame && (c >= RANDOM_CYCLES - 200
            || (c >= RANDOM_RESET - 12 && c < RANDOM_RESET + 2 && c != RANDOM_RESET - 4)))
          continue;
        if (in_frame) begin
          send = (seg_idx < 4 && c == sop_cycle + 2) || $urandom_range(0, 99) < 85;
        end else begin
          send = $urandom_range(0, 99) < load || c == RANDOM_RESET - 4;
          if (send) begin
            in_frame  = 1'b1;
            seg_idx   = 0;
            sop_cycle = c;
            cur_fid   = int'($urandom_range(0, 65535));
            case ($urandom_range(
                0, 9
            ))
              0, 1, 2, 3, 4: seg_total = 1;
              5, 6:          seg_total = int'($urandom_range(2, 5));
              7, 8:          seg_total = int'($urandom_range(6, 24));
              default:       seg_total = int'($urandom_range(150, 160));
            endcase
            if (short_frames) seg_total = 1;
            if (c == RANDOM_RESET - 4) seg_total = 40;
          end
        end
        if (!send) continue;

        seg_valid[k]  = 1'b1;
        seg_sop[k]    = seg_idx == 0;
        seg_eop[k]    = seg_idx == seg_total - 1;
        seg_handle[k] = HANDLE_W'(cur_fid);
        for (int j = 0; j < SEG_BYTES; j++)
        seg_data[k][8*j+:8] = frame_byte(cur_fid, seg_idx * SEG_BYTES + j);
        if (seg_eop[k]) seg_empty[k] = EMPTY_W'($urandom_range(0, 63));

        // expected effect
        if (!in_reset) begin
          if (seg_sop[k]) begin
            cur_seq = next_seq;
            next_seq++;
            frames_exp[epoch]++;
            f_handle[cur_seq]  = cur_fid;
            f_length[cur_seq]  = 0;
            f_time[cur_seq]    = -1;
            f_lane[cur_seq]    = -1;
            f_mac_err[cur_seq] = 1'b0;
          end
          if (sop_cycle < ((epoch == 1) ? RANDOM_RESET + 2 : RESET_END)) begin
            discard_exp[epoch]++;
          end else begin
            int bytes;
            bytes = seg_eop[k] ? SEG_BYTES - int'(seg_empty[k]) : SEG_BYTES;
            f_length[cur_seq] += bytes;
            if (f_time[cur_seq] < 0 && (seg_idx == 3 || seg_eop[k])) begin
              f_time[cur_seq]    = c;
              f_cap_len[cur_seq] = f_length[cur_seq];
              f_longer[cur_seq]  = !seg_eop[k];
            end
            if (seg_eop[k]) f_mac_err[cur_seq] = seg_err[k];
          end
        end

        seg_idx++;
        if (seg_eop[k]) in_frame = 1'b0;
      end

      // tokens, one at a time
      if (!in_reset && c > RESET_END + 1 && !tok_pending && c < RANDOM_CYCLES - 200
          && !(c >= RANDOM_RESET - 12 && c <= RANDOM_RESET + 2) && $urandom_range(
              0, 99
          ) < 5) begin
        tok_req     = 1'b1;
        tok_pending = 1'b1;
        tok_seq     = next_seq - int'($countones(seg_sop & seg_valid));
        tok_cycle   = c;
      end

      @(posedge clk);
      #1;
    end

    for (int e = 0; e < 2; e++) begin
      if (sum[e].frames_in != frames_exp[e] || sum[e].discard != discard_exp[e]
          || sum[e].bus_error != 0)
        fail($sformatf(
             "events epoch %0d: %p, expected %0d frames %0d discards",
             e,
             sum[e],
             frames_exp[e],
             discard_exp[e]
             ));
    end
    if (sum[1].bypass_qfull != qfull_seen || sum[1].bypass_age != age_seen || next_rel != next_seq)
      fail($sformatf(
           "epoch 1: %0d of %0d released, bypass events %p, seen %0d %0d",
           next_rel,
           next_seq,
           sum[1],
           qfull_seen,
           age_seen
           ));
    $display("random: %0d and %0d frames in the two epochs, %0d tokens, %0d queue full after reset",
             frames_exp[0], frames_exp[1], tokens, qfull_seen);
  endtask

  initial begin
    errors   = 0;
    expected = 0;
    matched  = 0;
    for (int c = 0; c < CYCLES; c++) begin
      reset_low[c] = 1'b0;
      tok_at[c]    = 1'b0;
      for (int k = 0; k < SEG_NUM; k++) sched[c][k] = '{0, 0, 0, 0, 0, 0, 0, 0};
      for (int l = 0; l < LANE_NUM; l++) exp_lane[c][l] = '{0, 0, 0, 0, 0, 0};
      for (int s = 0; s < SEG_NUM; s++) exp_rel[c][s] = '{0, 0, 0, 0, 0, 0, 0, 0, CAUSE_NONE};
    end
    ev_sum[0] = '{0, 0, 0, 0, 0};
    ev_sum[1] = '{0, 0, 0, 0, 0};

    if (TEST == 2) begin
      run_random();
      expected = matched;
      ev_exp   = ev_sum;
    end else begin
      if (TEST == 1) build_age();
      else build_main();

      for (int c = 0; c < CYCLES; c++) begin
        drive(c);
        if (c >= RESET_END + 1) check(c);
        @(posedge clk);
        #1;
      end
    end

    for (int p = 0; p < 2; p++) begin
      if (ev_sum[p] != ev_exp[p]) begin
        fail($sformatf("events phase %0d: %p, expected %p", p, ev_sum[p], ev_exp[p]));
      end
    end

    if (matched != expected) begin
      fail($sformatf("%0d of %0d expected outputs seen", matched, expected));
    end

    if (errors == 0)
      $display("PASS gec_ing_tb test %0d, %0d outputs checked at %0t", TEST, matched, $time);
    else $display("FAIL gec_ing_tb test %0d: %0d errors", TEST, errors);
    $finish;
  end

endmodule
