module gec_pss_ing_tb;
  import gec_pss_pkg::*;

  localparam int HIST_NUM = 8;
  localparam int SEGS_MAX = SCAN_BYTES / SEG_BYTES;
  localparam int TAIL_W = CARRY_BYTES * 8;
  localparam int CHECK_FROM = 4;
  localparam int PHASE_CYCLES = 2500;
  localparam int ERROR_PRINT = 20;

  typedef logic [$clog2(CLOSE_NUM)-1:0] entry_t;

  typedef enum int {
    ITEM_SEG,
    ITEM_IDLE,
    ITEM_BREAK,
    ITEM_PAUSE,
    ITEM_RESET
  } item_e;

  typedef enum int {
    MODE_MIX,
    MODE_DENSE,
    MODE_LONG,
    MODE_ERROR,
    MODE_PACED,
    MODE_NUM
  } mode_e;

  // one slot of bus traffic, or a gap, pause or reset between slots
  typedef struct {
    item_e kind;
    bit    sop;
    bit    eop;
    bit    err;
    int    empty;
    int    handle;
    int    cycles;
  } item_t;

  // inputs of one cycle
  typedef struct {
    bit                               rst;
    logic [SEG_NUM-1:0]               valid;
    logic [SEG_NUM-1:0]               sop;
    logic [SEG_NUM-1:0]               eop;
    logic [SEG_NUM-1:0]               err;
    logic [SEG_NUM-1:0][EMPTY_W-1:0]  empty;
    logic [SEG_NUM-1:0][HANDLE_W-1:0] handle;
    logic [SEG_NUM-1:0][SEG_W-1:0]    data;
    logic                             active_bank;
    logic [BANK_NUM-1:0][EPOCH_W-1:0] epoch;
    logic                             scan_enable;
  } cycle_t;

  // model of one frame during a bus cycle
  typedef struct {
    bit               scan;
    bit               eligible;
    int               seq;
    int               handle;
    bit               bank;
    int               epoch;
    bit               enable;
    int               segs;
    int               sop_cycle;
    logic [SEG_W-1:0] last;
    bit               ev_timeout;
    bit               ev_err;
    bit               ev_over;
    bit               ev_eop;
    bit               mac_err;
    int               len_err;
    int               len_eop;
  } frame_t;

  typedef struct {
    pss_close_t [CLOSE_NUM-1:0]        close;
    logic [SEG_NUM-1:0]                scan;
    logic [SEG_NUM-1:0]                sop;
    logic [SEG_NUM-1:0]                live;
    logic [SEG_NUM-1:0]                prefix;
    logic [SEG_NUM-1:0]                bank;
    logic [SEG_NUM-1:0][SEG_IDX_W-1:0] seg_idx;
    logic [SEG_NUM-1:0][SEG_LEN_W-1:0] bytes;
    logic [SEG_NUM-1:0][VIEW_W-1:0]    view;
    int                                bus_err;
    int                                discard;
  } expect_t;

  typedef struct {
    int frames;
    int close_eop;
    int close_err;
    int close_over;
    int close_timeout;
    int close_mac_err;
    int close_unscanned;
    int close_full;
    int err_full;
    int five;
    int four_sop;
    int bus_err;
    int bus_err_quiet;
    int discard;
    int ignored;
    int reset_open;
    int scanned_slots;
    int busy_both;
  } cover_t;

  logic                                       clk;
  logic                                       rst_n;
  logic       [    SEG_NUM-1:0]               seg_valid;
  logic       [    SEG_NUM-1:0][   SEG_W-1:0] seg_data;
  logic       [    SEG_NUM-1:0]               seg_sop;
  logic       [    SEG_NUM-1:0]               seg_eop;
  logic       [    SEG_NUM-1:0][ EMPTY_W-1:0] seg_empty;
  logic       [    SEG_NUM-1:0]               seg_err;
  logic       [    SEG_NUM-1:0][HANDLE_W-1:0] seg_handle;
  logic                                       active_bank;
  logic       [   BANK_NUM-1:0][ EPOCH_W-1:0] epoch;
  logic                                       scan_enable;
  pss_slot_t  [    SEG_NUM-1:0]               slot;
  pss_track_t [    SEG_NUM-1:0]               track;
  pss_close_t [  CLOSE_NUM-1:0]               close;
  logic       [   BANK_NUM-1:0]               bank_busy;
  logic       [CLOSE_NUM_W-1:0]               bus_err_num;
  logic       [CLOSE_NUM_W-1:0]               discard_num;

  gec_pss_ing u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_seg_valid  (seg_valid),
      .i_seg_data   (seg_data),
      .i_seg_sop    (seg_sop),
      .i_seg_eop    (seg_eop),
      .i_seg_empty  (seg_empty),
      .i_seg_err    (seg_err),
      .i_seg_handle (seg_handle),
      .i_active_bank(active_bank),
      .i_epoch      (epoch),
      .i_scan_enable(scan_enable),
      .o_slot       (slot),
      .o_track      (track),
      .o_close      (close),
      .o_bank_busy  (bank_busy),
      .o_bus_err    (bus_err_num),
      .o_discard    (discard_num)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus state
  item_t   items          [        $];
  cycle_t  hist           [ HIST_NUM];
  int      reset_left;
  int      pause_left;
  mode_e   mode;
  int      next_handle;
  int      bank_flip_pct;

  // model state
  bit      model_bus_open;
  frame_t  model_open;
  frame_t  entry_frame    [CLOSE_NUM];
  int      model_seq;
  expect_t exp_out;

  int      cyc;
  int      cycles;
  int      seed;
  int      errors;
  cover_t  cov;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic logic [SEG_W-1:0] rand_data();
    logic [SEG_W-1:0] data;
    for (int i = 0; i < SEG_W / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= ERROR_PRINT) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  // traffic items
  function automatic void push_item(item_e kind, int cycles_arg = 0);
    item_t it;
    it = '{
        kind: kind,
        sop: 1'b0,
        eop: 1'b0,
        err: 1'b0,
        empty: 0,
        handle: 0,
        cycles: cycles_arg
    };
    items.push_back(it);
  endfunction

  function automatic void push_seg(bit sop, bit eop, int empty = 0, bit err = 1'b0);
    item_t it;
    it.kind = ITEM_SEG;
    it.sop = sop;
    it.eop = eop;
    it.err = err;
    it.empty = eop ? empty : int'($urandom % SEG_BYTES);
    it.handle = sop ? next_handle : int'($urandom % (1 << HANDLE_W));
    it.cycles = 0;
    if (sop) next_handle = (next_handle + 1) % (1 << HANDLE_W);
    items.push_back(it);
  endfunction

  // a frame of len bytes, cut after cut_seg segments when cut_seg > 0, with an optional
  // pause and reset before segment pause_seg and reset_seg
  function automatic void push_frame(int len, int cut_seg = 0, int gap_pct = 0, int break_pct = 0,
                                     int pause_seg = -1, int pause = 0, int reset_seg = -1,
                                     bit err = 1'b0);
    int segs;
    int sent;
    segs = (len + SEG_BYTES - 1) / SEG_BYTES;
    sent = (cut_seg > 0 && cut_seg < segs) ? cut_seg : segs;
    for (int i = 0; i < sent; i++) begin
      if (i > 0 && chance(gap_pct)) push_item(ITEM_IDLE);
      if (i > 0 && chance(break_pct)) push_item(ITEM_BREAK);
      if (i == pause_seg) push_item(ITEM_PAUSE, pause);
      if (i == reset_seg) push_item(ITEM_RESET, rand_range(1, 3));
      push_seg(i == 0, cut_seg == 0 && i == segs - 1, segs * SEG_BYTES - len, err);
    end
  endfunction

  function automatic void push_idle_slots(int n);
    for (int i = 0; i < n; i++) push_item(ITEM_IDLE);
  endfunction

  function automatic int pick_length();
    int r;
    r = int'($urandom % 100);
    case (mode)
      MODE_DENSE: return (r < 80) ? rand_range(1, 64) : rand_range(65, 192);
      MODE_LONG: begin
        case ($urandom % 8)
          0: return SCAN_BYTES;
          1: return SCAN_BYTES - 1;
          2: return SCAN_BYTES + 1;
          3: return SCAN_BYTES - SEG_BYTES;
          4: return SCAN_BYTES + SEG_BYTES;
          5: return 20000;
          default: return rand_range(9000, 20000);
        endcase
      end
      MODE_ERROR: return (r < 10) ? rand_range(15000, 20000) : rand_range(1, 3000);
      default: begin
        if (r < 20) return rand_range(1, 64);
        if (r < 90) return rand_range(65, 1518);
        return rand_range(1519, 9600);
      end
    endcase
  endfunction

  function automatic void refill();
    int len;
    int segs;
    int gap_pct;
    int break_pct;
    int cut_seg;
    int pause_seg;
    int pause;
    int reset_seg;
    bit err;

    len       = pick_length();
    segs      = (len + SEG_BYTES - 1) / SEG_BYTES;
    gap_pct   = 0;
    break_pct = 0;
    cut_seg   = 0;
    pause_seg = -1;
    pause     = 0;
    reset_seg = -1;
    err       = chance(5);

    case (mode)
      MODE_MIX: begin
        gap_pct   = 10;
        break_pct = 3;
      end
      MODE_DENSE: if (chance(5)) cut_seg = segs;
      MODE_LONG: begin
        gap_pct = 5;
        if (chance(20)) cut_seg = rand_range(SEGS_MAX - 2, SEGS_MAX + 3);
      end
      MODE_PACED: begin
        gap_pct   = 30;
        break_pct = 20;
        if (chance(5)) begin
          pause_seg = rand_range(1, segs);
          pause     = rand_range(1, 40);
        end
      end
      MODE_ERROR: begin
        gap_pct   = 15;
        break_pct = 5;
        err       = chance(20);
        if (chance(25)) cut_seg = rand_range(1, segs + 1);
        if (chance(12)) begin
          pause_seg = rand_range(1, segs);
          pause     = rand_range(100, 220);
        end
        if (chance(3)) reset_seg = rand_range(1, segs);
        if (chance(15)) push_frame(SEG_BYTES * rand_range(1, 3));
      end
      default:    ;
    endcase

    // stray segments outside a frame
    if (mode == MODE_ERROR && chance(20)) begin
      for (int i = rand_range(1, 3); i > 0; i--) push_seg(1'b0, chance(30), rand_range(0, 63));
    end
    if (mode != MODE_DENSE && chance(1)) push_item(ITEM_RESET, rand_range(1, 4));

    push_frame(len, cut_seg, gap_pct, break_pct, pause_seg, pause, reset_seg, err);
    if (mode == MODE_MIX && chance(10)) push_idle_slots(rand_range(1, 12));
  endfunction

  // fixed cases: five closes in a cycle, frames around the 16,384-byte limit, time-outs at
  // the bound, segments after reset
  function automatic void push_directed();
    // five closes, twice
    for (int i = 0; i < 2; i++) begin
      push_item(ITEM_BREAK);
      push_idle_slots(3);
      push_seg(1'b1, 1'b0);
      push_seg(1'b1, 1'b1, 0);
      push_seg(1'b1, 1'b1, 10);
      push_seg(1'b1, 1'b1, 63);
      push_seg(1'b1, 1'b1, 1, 1'b1);
    end

    // around the scan limit
    push_item(ITEM_BREAK);
    push_frame(SCAN_BYTES);
    push_frame(SCAN_BYTES - 1, 0, 0, 0, -1, 0, -1, 1'b1);
    push_frame(SCAN_BYTES + 1, 0, 0, 0, -1, 0, -1, 1'b1);
    push_frame(20000);
    push_frame(SCAN_BYTES - SEG_BYTES);

    // oversize segment and an sop in one cycle, then the same with the eop in between
    push_item(ITEM_BREAK);
    push_item(ITEM_IDLE);
    push_frame(SCAN_BYTES, SEGS_MAX);
    push_seg(1'b1, 1'b1, 5);
    push_item(ITEM_BREAK);
    push_item(ITEM_IDLE);
    push_frame(SCAN_BYTES + SEG_BYTES, SEGS_MAX + 1);
    push_seg(1'b1, 1'b1, 5);
    push_item(ITEM_BREAK);
    push_item(ITEM_IDLE);
    push_frame(SCAN_BYTES + SEG_BYTES);
    push_seg(1'b1, 1'b1, 5);

    // eop in the last cycle before the time-out and in the time-out cycle
    push_item(ITEM_BREAK);
    push_seg(1'b1, 1'b0);
    push_item(ITEM_PAUSE, TIMEOUT_CYCLES - 2);
    push_seg(1'b0, 1'b1, 3);
    push_item(ITEM_BREAK);
    push_seg(1'b1, 1'b0);
    push_item(ITEM_PAUSE, TIMEOUT_CYCLES - 1);
    push_seg(1'b0, 1'b1, 3);

    // sop in the time-out cycle, then an sop after a timed-out frame
    push_item(ITEM_BREAK);
    push_seg(1'b1, 1'b0);
    push_item(ITEM_PAUSE, TIMEOUT_CYCLES - 1);
    push_seg(1'b1, 1'b1, 7);
    push_item(ITEM_BREAK);
    push_seg(1'b1, 1'b0);
    push_seg(1'b0, 1'b0);
    push_item(ITEM_PAUSE, 2 * TIMEOUT_CYCLES);
    push_seg(1'b0, 1'b0);
    push_seg(1'b0, 1'b0);
    push_item(ITEM_PAUSE, 3);
    push_seg(1'b1, 1'b1, 9);

    // stray segments
    push_item(ITEM_BREAK);
    push_seg(1'b0, 1'b0);
    push_seg(1'b0, 1'b1, 4);
    push_seg(1'b1, 1'b1, 0);
    push_seg(1'b0, 1'b0);

    // reset mid-frame, and a frame in the first cycle after reset
    push_item(ITEM_BREAK);
    push_seg(1'b1, 1'b0);
    push_seg(1'b0, 1'b0);
    push_item(ITEM_RESET, 2);
    push_seg(1'b0, 1'b0);
    push_seg(1'b0, 1'b1, 2);
    push_item(ITEM_RESET, 1);
    push_seg(1'b1, 1'b1, 0);
    push_seg(1'b1, 1'b0);
    push_seg(1'b0, 1'b1, 60);
  endfunction

  // inputs of the cycle
  function automatic void drive(output cycle_t c);
    item_t it;
    bit    stop;

    c.rst    = 1'b0;
    c.valid  = '0;
    c.sop    = '0;
    c.eop    = '0;
    c.err    = '0;
    c.empty  = '0;
    c.handle = '0;
    for (int k = 0; k < SEG_NUM; k++) begin
      c.data[k]   = rand_data();
      c.err[k]    = 1'($urandom);
      c.empty[k]  = EMPTY_W'($urandom);
      c.handle[k] = HANDLE_W'($urandom);
    end

    stop = 1'b0;
    if (reset_left > 0) begin
      reset_left--;
      c.rst = 1'b1;
      stop  = 1'b1;
    end else if (pause_left > 0) begin
      pause_left--;
      stop = 1'b1;
    end else if (items.size() > 0 && items[0].kind == ITEM_RESET) begin
      it = items.pop_front();
      reset_left = it.cycles - 1;
      c.rst = 1'b1;
      stop = 1'b1;
    end

    for (int k = 0; k < SEG_NUM && !stop; k++) begin
      if (items.size() == 0) refill();
      it = items[0];
      case (it.kind)
        ITEM_SEG: begin
          void'(items.pop_front());
          c.valid[k] = 1'b1;
          c.sop[k]   = it.sop;
          c.eop[k]   = it.eop;
          c.err[k]   = it.err;
          if (it.eop) c.empty[k] = EMPTY_W'(it.empty);
          if (it.sop) c.handle[k] = HANDLE_W'(it.handle);
        end
        ITEM_IDLE: void'(items.pop_front());
        ITEM_BREAK: begin
          void'(items.pop_front());
          stop = 1'b1;
        end
        ITEM_PAUSE: begin
          void'(items.pop_front());
          pause_left = it.cycles;
          stop = 1'b1;
        end
        default:   stop = 1'b1;
      endcase
    end

    // junk on the bus during reset
    if (c.rst) begin
      c.valid = SEG_NUM'($urandom);
      c.sop   = SEG_NUM'($urandom);
      c.eop   = SEG_NUM'($urandom);
    end else if (!c.valid[0] && chance(2)) begin
      // flags without valid are ignored
      c.sop[0] = 1'b1;
      c.eop[0] = 1'b1;
    end

    // table inputs
    c.active_bank = hist[(cyc+HIST_NUM-1)%HIST_NUM].active_bank;
    c.epoch       = hist[(cyc+HIST_NUM-1)%HIST_NUM].epoch;
    c.scan_enable = hist[(cyc+HIST_NUM-1)%HIST_NUM].scan_enable;
    if (chance(bank_flip_pct)) c.active_bank = ~c.active_bank;
    if (chance(5)) c.epoch[$urandom%BANK_NUM] = EPOCH_W'($urandom);
    if (chance(2)) c.scan_enable = ~c.scan_enable;

    rst_n       = !c.rst;
    seg_valid   = c.valid;
    seg_sop     = c.sop;
    seg_eop     = c.eop;
    seg_err     = c.err;
    seg_empty   = c.empty;
    seg_handle  = c.handle;
    seg_data    = c.data;
    active_bank = c.active_bank;
    epoch       = c.epoch;
    scan_enable = c.scan_enable;
  endfunction

  // model: one segment of frame e in slot k
  function automatic void model_segment(entry_t e, int k, cycle_t c);
    int bytes;
    if (!entry_frame[e].scan) begin
      cov.ignored++;
      return;
    end
    bytes = c.eop[k] ? SEG_BYTES - int'(c.empty[k]) : SEG_BYTES;
    exp_out.live[k] = 1'b1;
    exp_out.scan[k] = entry_frame[e].enable;
    exp_out.bank[k] = entry_frame[e].bank;
    exp_out.seg_idx[k] = SEG_IDX_W'(entry_frame[e].segs);
    exp_out.bytes[k] = SEG_LEN_W'(bytes);
    exp_out.prefix[k] = entry_frame[e].segs > 0;
    exp_out.view[k] = {c.data[k], entry_frame[e].last[SEG_W-1-:TAIL_W]};
    if (entry_frame[e].enable) cov.scanned_slots++;
    entry_frame[e].segs++;
    entry_frame[e].last = c.data[k];
    if (c.eop[k]) begin
      entry_frame[e].ev_eop  = 1'b1;
      entry_frame[e].len_eop = (entry_frame[e].segs - 1) * SEG_BYTES + bytes;
      entry_frame[e].mac_err = c.err[k];
      entry_frame[e].scan    = 1'b0;
    end else if (entry_frame[e].segs == SEGS_MAX) begin
      entry_frame[e].ev_over = 1'b1;
      entry_frame[e].scan    = 1'b0;
    end
  endfunction

  // model: bus cycle t, whose bus register cycle is t + 1
  function automatic void model_step(int t);
    cycle_t c;
    cycle_t n;
    entry_t cur;
    int     sops;
    int     closes;

    c = hist[t%HIST_NUM];
    n = hist[(t+1)%HIST_NUM];
    exp_out = '{default: '0};

    if (c.rst || n.rst) begin
      if (model_bus_open && !c.rst) cov.reset_open++;
      model_bus_open  = 1'b0;
      model_open.scan = 1'b0;
      model_seq       = 0;
      return;
    end

    for (int e = 0; e < CLOSE_NUM; e++) entry_frame[e] = '{default: '0};
    entry_frame[0]            = model_open;
    entry_frame[0].eligible   = model_open.scan;
    entry_frame[0].ev_timeout = 1'b0;
    entry_frame[0].ev_err     = 1'b0;
    entry_frame[0].ev_over    = 1'b0;
    entry_frame[0].ev_eop     = 1'b0;
    entry_frame[0].mac_err    = 1'b0;
    if (entry_frame[0].scan && t - entry_frame[0].sop_cycle >= TIMEOUT_CYCLES) begin
      entry_frame[0].ev_timeout = 1'b1;
      entry_frame[0].scan       = 1'b0;
    end

    cur  = 0;
    sops = 0;
    for (int k = 0; k < SEG_NUM; k++) begin
      if (!c.valid[k]) continue;
      if (c.sop[k]) begin
        sops++;
        if (model_bus_open) begin
          exp_out.bus_err++;
          cov.bus_err++;
          if (entry_frame[cur].eligible && !entry_frame[cur].ev_over) begin
            entry_frame[cur].ev_err = 1'b1;
            entry_frame[cur].len_err = entry_frame[cur].segs * SEG_BYTES;
          end else begin
            if (entry_frame[cur].ev_over) cov.err_full++;
            cov.bus_err_quiet++;
          end
        end
        cur                        = entry_t'(k + 1);
        entry_frame[cur].eligible  = 1'b1;
        entry_frame[cur].scan      = 1'b1;
        entry_frame[cur].seq       = model_seq;
        entry_frame[cur].handle    = int'(c.handle[k]);
        entry_frame[cur].bank      = n.active_bank;
        entry_frame[cur].epoch     = int'(n.epoch[n.active_bank]);
        entry_frame[cur].enable    = n.scan_enable;
        entry_frame[cur].segs      = 0;
        entry_frame[cur].sop_cycle = t;
        model_seq                  = (model_seq + 1) % (1 << SEQ_W);
        model_bus_open             = 1'b1;
        exp_out.sop[k]             = 1'b1;
        cov.frames++;
        model_segment(cur, k, c);
      end else if (!model_bus_open) begin
        exp_out.discard++;
        cov.discard++;
      end else begin
        model_segment(cur, k, c);
      end
      if (c.eop[k]) model_bus_open = 1'b0;
    end
    if (sops == SEG_NUM) cov.four_sop++;

    // close records, time-out before sop before oversize before eop
    closes = 0;
    for (int e = 0; e < CLOSE_NUM; e++) begin
      pss_close_t r;
      r = '0;
      if (entry_frame[e].eligible
          && (entry_frame[e].ev_timeout || entry_frame[e].ev_err || entry_frame[e].ev_over || entry_frame[e].ev_eop)) begin
        r.valid   = 1'b1;
        r.seq     = SEQ_W'(entry_frame[e].seq);
        r.handle  = HANDLE_W'(entry_frame[e].handle);
        r.epoch   = EPOCH_W'(entry_frame[e].epoch);
        r.scanned = entry_frame[e].enable;
        if (entry_frame[e].ev_timeout) begin
          r.timeout = 1'b1;
          r.length  = LEN_W'(entry_frame[e].segs * SEG_BYTES);
          cov.close_timeout++;
        end else if (entry_frame[e].ev_err) begin
          r.bus_err = 1'b1;
          r.length  = LEN_W'(entry_frame[e].len_err);
          cov.close_err++;
        end else if (entry_frame[e].ev_over) begin
          r.oversize = 1'b1;
          r.length   = LEN_W'(SCAN_BYTES);
          cov.close_over++;
        end else begin
          r.mac_err = entry_frame[e].mac_err;
          r.length  = LEN_W'(entry_frame[e].len_eop);
          cov.close_eop++;
          if (entry_frame[e].mac_err) cov.close_mac_err++;
          if (entry_frame[e].len_eop == SCAN_BYTES) cov.close_full++;
        end
        if (!entry_frame[e].enable) cov.close_unscanned++;
        closes++;
      end
      exp_out.close[e] = r;
    end
    if (closes == CLOSE_NUM) cov.five++;

    model_open = entry_frame[cur];
    if (!model_bus_open) model_open.scan = 1'b0;
  endfunction

  function automatic string close_text(pss_close_t c);
    return $sformatf(
        {
          "valid %0d seq %0d handle %h length %0d epoch %0d scanned %0d mac_err %0d ",
          "bus_err %0d oversize %0d timeout %0d"
        },
        c.valid,
        c.seq,
        c.handle,
        c.length,
        c.epoch,
        c.scanned,
        c.mac_err,
        c.bus_err,
        c.oversize,
        c.timeout
    );
  endfunction

  function automatic void check_outputs();
    for (int e = 0; e < CLOSE_NUM; e++) begin
      if (close[e].valid !== exp_out.close[e].valid
          || (exp_out.close[e].valid && close[e] !== exp_out.close[e]))
        fail($sformatf(
             "close %0d is %s, expected %s", e, close_text(close[e]), close_text(exp_out.close[e])
             ));
    end

    for (int k = 0; k < SEG_NUM; k++) begin
      if (slot[k].scan !== exp_out.scan[k] || track[k].scan !== exp_out.scan[k])
        fail($sformatf(
             "slot %0d scan %b track scan %b, expected %b",
             k,
             slot[k].scan,
             track[k].scan,
             exp_out.scan[k]
             ));
      if (track[k].sop !== exp_out.sop[k])
        fail($sformatf("slot %0d sop %b, expected %b", k, track[k].sop, exp_out.sop[k]));
      if (exp_out.live[k] && track[k].seg_idx !== exp_out.seg_idx[k])
        fail($sformatf(
             "slot %0d track seg_idx %0d, expected %0d", k, track[k].seg_idx, exp_out.seg_idx[k]));
      if (exp_out.scan[k]) begin
        if (slot[k].seg_idx !== exp_out.seg_idx[k] || slot[k].bank !== exp_out.bank[k]
            || slot[k].bytes !== exp_out.bytes[k])
          fail($sformatf(
               "slot %0d seg_idx %0d bank %0d bytes %0d, expected %0d %0d %0d",
               k,
               slot[k].seg_idx,
               slot[k].bank,
               slot[k].bytes,
               exp_out.seg_idx[k],
               exp_out.bank[k],
               exp_out.bytes[k]
               ));
        if (slot[k].view[VIEW_BYTES-1:CARRY_BYTES] !== exp_out.view[k][VIEW_W-1:TAIL_W])
          fail($sformatf("slot %0d segment bytes differ", k));
        if (exp_out.prefix[k] && slot[k].view[CARRY_BYTES-1:0] !== exp_out.view[k][TAIL_W-1:0])
          fail($sformatf(
               "slot %0d preceding bytes %h, expected %h",
               k,
               slot[k].view[CARRY_BYTES-1:0],
               exp_out.view[k][TAIL_W-1:0]
               ));
      end
    end

    if (int'(bus_err_num) !== exp_out.bus_err || int'(discard_num) !== exp_out.discard)
      fail($sformatf(
           "bus_err %0d discard %0d, expected %0d %0d",
           bus_err_num,
           discard_num,
           exp_out.bus_err,
           exp_out.discard
           ));
  endfunction

  // a frame on the bank is in the bus register, open for scanning, or scanned on o_slot
  function automatic void check_busy();
    cycle_t                bus;
    logic   [BANK_NUM-1:0] want;
    bus  = hist[(cyc+HIST_NUM-1)%HIST_NUM];
    want = '0;
    if (!bus.rst && |(bus.valid & bus.sop)) want[active_bank] = 1'b1;
    if (model_open.scan) want[model_open.bank] = 1'b1;
    for (int k = 0; k < SEG_NUM; k++) begin
      if (exp_out.scan[k]) want[exp_out.bank[k]] = 1'b1;
    end
    if (bank_busy !== want) fail($sformatf("bank_busy %b, expected %b", bank_busy, want));
    if (&want) cov.busy_both++;
  endfunction

  function automatic void check_cover();
    if (cov.close_eop == 0) fail("no eop close");
    if (cov.close_err == 0) fail("no bus-rule close");
    if (cov.close_over == 0) fail("no oversize close");
    if (cov.close_timeout == 0) fail("no time-out close");
    if (cov.close_mac_err == 0) fail("no mac error");
    if (cov.close_unscanned == 0) fail("no frame with scanning disabled");
    if (cov.close_full == 0) fail("no 16,384-byte frame");
    if (cov.err_full == 0) fail("no sop after the oversize segment in one cycle");
    if (cov.five == 0) fail("no cycle with five closes");
    if (cov.four_sop == 0) fail("no cycle with four frames");
    if (cov.bus_err_quiet == 0) fail("no sop after a frame closed for scanning");
    if (cov.discard == 0) fail("no discard");
    if (cov.ignored == 0) fail("no ignored segment");
    if (cov.reset_open == 0) fail("no reset with a frame open");
    if (cov.busy_both == 0) fail("never both banks busy");
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));

    rst_n          = 1'b0;
    errors         = 0;
    cov            = '{default: 0};
    next_handle    = 'h1000;
    reset_left     = CHECK_FROM;
    pause_left     = 0;
    mode           = MODE_MIX;
    bank_flip_pct  = 2;
    model_bus_open = 1'b0;
    model_open     = '{default: '0};
    model_seq      = 0;
    exp_out        = '{default: '0};
    for (int i = 0; i < HIST_NUM; i++) hist[i] = '{default: '0};
    push_directed();

    for (cyc = 0; cyc < cycles; cyc++) begin
      @(negedge clk);
      if (cyc >= 2) begin
        model_step(cyc - 2);
        if (cyc >= CHECK_FROM) check_outputs();
      end

      if (cyc % PHASE_CYCLES == 0 && cyc > 0) begin
        mode          = mode_e'((cyc / PHASE_CYCLES + seed) % MODE_NUM);
        bank_flip_pct = chance(20) ? 50 : 2;
      end
      drive(hist[cyc%HIST_NUM]);
      #0.5;
      if (cyc >= CHECK_FROM) check_busy();
    end

    check_cover();
    $display("frames %0d: eop %0d, bus-rule %0d, oversize %0d, time-out %0d, mac error %0d",
             cov.frames, cov.close_eop, cov.close_err, cov.close_over, cov.close_timeout,
             cov.close_mac_err);
    $display("five-close cycles %0d, four-sop cycles %0d, bus errors %0d, discards %0d", cov.five,
             cov.four_sop, cov.bus_err, cov.discard);
    $display("ignored segments %0d, resets with a frame open %0d, scanned slots %0d", cov.ignored,
             cov.reset_open, cov.scanned_slots);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("%0d errors", errors);
      $display("FAIL");
    end
    $finish;
  end

endmodule
