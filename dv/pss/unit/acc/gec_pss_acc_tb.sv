module gec_pss_acc_tb;
  import gec_pss_pkg::*;

  parameter int SIG_NUM = SIG_NUM_MAX;

  // queue capacity and stall figures of the microarchitecture document
  localparam int CAPACITY = 1032;
  localparam int STALL_FOUR = 256;
  localparam int STALL_LINE = 575;
  localparam int LINE_NUM = 25;
  localparam int LINE_CYCLES = 14;

  // cycles after the bus cycle c that closes a frame
  localparam int TRACK_AT = ING_LAT;
  localparam int HIT_AT = ING_LAT + CMP_LAT;
  localparam int PUSH_AT = HIT_AT + ACC_LAT;
  localparam int QUEUE_AT = PUSH_AT + 1;
  localparam int RING = 16;
  localparam int SLOT_BYTES = RESULT_W / 8;

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_FOUR,
    MODE_LINE
  } mode_e;

  // one bus cycle as the accumulator sees it
  typedef struct {
    int                         cycle;
    pss_track_t [SEG_NUM-1:0]   track;
    pss_close_t [CLOSE_NUM-1:0] close;
    pss_hit_t [SEG_NUM-1:0]     hit;
  } item_t;

  // a frame as the model follows it
  typedef struct {
    bit                     open;
    bit                     ghost;
    int                     entry;
    int                     segments;
    pss_close_t             close;
    logic [SIG_NUM_MAX-1:0] match;
    bit                     found;
    logic [SIG_IDX_W-1:0]   first_sig;
    logic [OFFSET_W-1:0]    first_end;
  } frame_t;

  typedef struct {
    pss_result_t result;
    int          cycle;
    bit          timed;
  } queued_t;

  logic                                         clk;
  logic                                         rst_n;
  pss_hit_t    [    SEG_NUM-1:0]                hit;
  pss_track_t  [    SEG_NUM-1:0]                track;
  pss_close_t  [  CLOSE_NUM-1:0]                close;
  logic        [CLOSE_NUM_W-1:0]                push_num;
  pss_result_t [  CLOSE_NUM-1:0]                push_data;
  logic        [CLOSE_NUM_W-1:0]                frames_num;
  logic        [CLOSE_NUM_W-1:0]                matched_num;
  logic        [CLOSE_NUM_W-1:0]                mac_err_num;
  logic        [CLOSE_NUM_W-1:0]                lost_num;
  logic        [SIG_NUM_MAX-1:0]                count_clear;
  logic                                         count_clear_all;
  logic        [SIG_NUM_MAX-1:0][SIG_CNT_W-1:0] sig_count;
  logic                                         tvalid;
  logic                                         tready;
  logic        [AXIS_DATA_W-1:0]                tdata;
  logic        [AXIS_KEEP_W-1:0]                tkeep;
  logic                                         tlast;

  gec_pss_acc #(
      .SIG_NUM(SIG_NUM)
  ) u_acc (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_hit            (hit),
      .i_track          (track),
      .i_close          (close),
      .o_push_num       (push_num),
      .o_push_data      (push_data),
      .o_frames         (frames_num),
      .o_matched        (matched_num),
      .o_mac_err        (mac_err_num),
      .i_count_clear    (count_clear),
      .i_count_clear_all(count_clear_all),
      .o_sig_count      (sig_count)
  );

  gec_pss_out u_out (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_push_num   (push_num),
      .i_push_data  (push_data),
      .o_lost       (lost_num),
      .o_axis_tvalid(tvalid),
      .i_axis_tready(tready),
      .o_axis_tdata (tdata),
      .o_axis_tkeep (tkeep),
      .o_axis_tlast (tlast)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stimulus controls
  mode_e                                          mode;
  int                                             now;
  int                                             ready_pct;
  int                                             stall_left;
  int                                             five_pct;
  int                                             clear_pct;
  int                                             line_step;
  int                                             reset_left;
  bit                                             timed_phase;
  bit                                             late;

  // generator and model state
  item_t                                          ring_item    [     RING];
  int                                             ring_cycle   [     RING];
  bit                                             ring_timed   [     RING];
  pss_result_t                                    ring_result  [     RING] [$];
  logic        [SIG_NUM_MAX-1:0][CLOSE_NUM_W-1:0] ring_inc     [     RING];
  frame_t                                         frame;
  logic        [      SEQ_W-1:0]                  next_seq;
  pss_close_t  [  CLOSE_NUM-1:0]                  gen_close;
  pss_result_t                                    gen_result   [CLOSE_NUM];
  bit                                             gen_closed   [CLOSE_NUM];

  queued_t                                        queue        [        $];
  queued_t                                        beat         [        $];
  bit                                             beat_valid;
  int                                             lost_expect;
  logic        [SIG_NUM_MAX-1:0][  SIG_CNT_W-1:0] count_model;

  // results
  int                                             errors;
  int                                             frames_total;
  int                                             five_cycles;
  int                                             spanning;
  int                                             lost_total;
  int                                             lost_model;
  int                                             shown_total;
  int                                             timed_total;
  int                                             latency_min;
  int                                             latency_max;
  int                                             found_total;
  int                                             clears;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("error at cycle %0d: %s", now, what);
  endfunction

  // hit of one scanned slot, found exactly when a signature matched
  function automatic pss_hit_t random_hit();
    pss_hit_t h;
    h = '0;
    if ($urandom_range(99, 0) < 30) begin
      for (int i = 0; i < SIG_NUM; i++) begin
        if ($urandom_range(99, 0) < 8) h.match[i] = 1'b1;
      end
      if (h.match == '0) h.match[$urandom_range(SIG_NUM-1, 0)] = 1'b1;
      h.found = 1'b1;
      do begin
        h.first_sig = SIG_IDX_W'($urandom_range(SIG_NUM - 1, 0));
      end while (!h.match[h.first_sig]);
      h.first_pos = POS_IDX_W'($urandom());
    end else if ($urandom_range(1, 0) == 1) begin
      h.first_pos = POS_IDX_W'($urandom());
      h.first_sig = SIG_IDX_W'($urandom());
    end
    return h;
  endfunction

  // anything at all on a slot that is not scanned
  function automatic pss_hit_t junk_hit();
    pss_hit_t h;
    h = pss_hit_t'({$urandom(), $urandom()});
    return h;
  endfunction

  function automatic void close_frame(bit mac_err, bit bus_err, bit oversize, bit timeout);
    pss_result_t r;
    int          entry;
    entry = frame.entry;
    frame.close.valid = 1'b1;
    frame.close.mac_err = mac_err;
    frame.close.bus_err = bus_err;
    frame.close.oversize = oversize;
    frame.close.timeout = timeout;
    gen_close[entry] = frame.close;
    r = '0;
    r.seq = frame.close.seq;
    r.handle = frame.close.handle;
    r.length = frame.close.length;
    r.epoch = frame.close.epoch;
    r.scanned = frame.close.scanned;
    r.mac_err = mac_err;
    r.bus_err = bus_err;
    r.oversize = oversize;
    r.timeout = timeout;
    if (frame.close.scanned) begin
      r.match = frame.match;
      r.found = frame.found;
      r.first_sig = frame.first_sig;
      r.first_end = frame.first_end;
    end
    gen_result[entry] = r;
    gen_closed[entry] = 1'b1;
    if (frame.segments > SEG_NUM) spanning++;
    frame.open = 1'b0;
  endfunction

  // a new frame in slot s, closing the open one by a bus-rule error
  function automatic void start_frame(ref item_t it, input int s, input bit scanned);
    if (frame.open) close_frame(1'b0, 1'b1, 1'b0, 1'b0);
    frame = '{default: '0};
    frame.open = 1'b1;
    frame.entry = s + 1;
    frame.close.seq = next_seq;
    frame.close.handle = HANDLE_W'($urandom());
    frame.close.length = LEN_W'($urandom_range(SCAN_BYTES, 1));
    frame.close.epoch = EPOCH_W'($urandom());
    frame.close.scanned = scanned;
    next_seq++;
    it.track[s].sop = scanned || $urandom_range(1, 0) == 1;
  endfunction

  // next segment of the open frame in slot s
  function automatic void add_segment(ref item_t it, input int s);
    it.track[s].scan = frame.close.scanned;
    it.track[s].seg_idx = SEG_IDX_W'(frame.segments);
    if (frame.close.scanned) begin
      it.hit[s] = random_hit();
      frame.match |= it.hit[s].match;
      if (it.hit[s].found && !frame.found) begin
        frame.found = 1'b1;
        frame.first_sig = it.hit[s].first_sig;
        frame.first_end = {it.track[s].seg_idx, it.hit[s].first_pos};
      end
    end else begin
      it.hit[s] = junk_hit();
      it.track[s].seg_idx = SEG_IDX_W'($urandom());
    end
    frame.segments++;
  endfunction

  function automatic void random_slot(ref item_t it, input int s);
    int draw;
    bit here;
    here = 1'b0;
    draw = $urandom_range(99, 0);
    if (frame.open) begin
      if (draw < 12) begin
        start_frame(it, s, $urandom_range(9, 0) != 0);
        add_segment(it, s);
        here = 1'b1;
      end else if (draw < 25) begin
        it.hit[s] = junk_hit();
      end else begin
        add_segment(it, s);
        here = 1'b1;
      end
    end else if (frame.ghost && draw < 50) begin
      it.hit[s] = junk_hit();
      it.track[s].seg_idx = SEG_IDX_W'($urandom());
    end else if (draw < 60) begin
      start_frame(it, s, $urandom_range(9, 0) != 0);
      add_segment(it, s);
      here = 1'b1;
    end else begin
      it.hit[s] = junk_hit();
    end

    // eop, the oversize segment, or more to come
    if (here) begin
      draw = $urandom_range(99, 0);
      if (frame.segments == SCAN_BYTES / SEG_BYTES) begin
        close_frame(1'b0, 1'b0, 1'b1, 1'b0);
        frame.ghost = 1'b1;
      end else if (draw < 40 && frame.segments <= 6 || draw < 2) begin
        close_frame($urandom_range(9, 0) == 0, 1'b0, 1'b0, 1'b0);
      end
    end
  endfunction

  // bus cycle b and the results that close in it
  function automatic void generate_cycle(int b);
    item_t it;
    int    closes;
    it.cycle = b;
    it.track = '0;
    it.close = '0;
    it.hit = '0;
    gen_close = '0;
    for (int j = 0; j < CLOSE_NUM; j++) gen_closed[j] = 1'b0;
    if (frame.open) frame.entry = 0;

    case (mode)
      MODE_RANDOM: begin
        if (frame.open && $urandom_range(999, 0) < 15) begin
          // time-out, with the frame's segments of this cycle ignored
          close_frame(1'b0, 1'b0, 1'b0, 1'b1);
          frame.ghost = 1'b1;
        end
        if (frame.open && $urandom_range(99, 0) < five_pct) begin
          for (int s = 0; s < SEG_NUM; s++) begin
            start_frame(it, s, 1'b1);
            add_segment(it, s);
            close_frame(1'b0, 1'b0, 1'b0, 1'b0);
          end
        end else begin
          for (int s = 0; s < SEG_NUM; s++) random_slot(it, s);
        end
      end
      MODE_FOUR, MODE_LINE: begin
        int num;
        if (frame.open) close_frame(1'b0, 1'b0, 1'b0, 1'b1);
        frame.ghost = 1'b0;
        num = SEG_NUM;
        if (mode == MODE_LINE) begin
          num = (LINE_NUM * (line_step + 1)) / LINE_CYCLES - (LINE_NUM * line_step) / LINE_CYCLES;
          line_step++;
        end
        for (int s = 0; s < num; s++) begin
          start_frame(it, s, 1'b1);
          add_segment(it, s);
          close_frame(1'b0, 1'b0, 1'b0, 1'b0);
        end
      end
      default: begin
        if (frame.open) close_frame(1'b0, 1'b0, 1'b0, 1'b1);
        frame.ghost = 1'b0;
      end
    endcase

    it.close = gen_close;
    ring_item[b%RING] = it;

    ring_cycle[b%RING] = b;
    ring_result[b%RING].delete();
    ring_inc[b%RING] = '0;
    closes = 0;
    for (int j = 0; j < CLOSE_NUM; j++) begin
      if (gen_closed[j]) begin
        ring_result[b%RING].push_back(gen_result[j]);
        closes++;
        for (int i = 0; i < SIG_NUM; i++) begin
          ring_inc[b%RING][i] = ring_inc[b%RING][i] + CLOSE_NUM_W'(gen_result[j].match[i]);
        end
        if (gen_result[j].found) found_total++;
      end
    end
    if (closes == CLOSE_NUM) five_cycles++;
    frames_total += closes;

    // On time unless a five-result cycle left a result behind that a cycle
    // of three or fewer has not yet taken up.
    ring_timed[b%RING] = timed_phase && closes < CLOSE_NUM && (!late || closes < SEG_NUM);
    if (closes == CLOSE_NUM) late = 1'b1;
    else if (closes < SEG_NUM) late = 1'b0;
  endfunction

  function automatic void reset_model();
    frame = '{default: '0};
    next_seq = '0;
    late = 1'b0;
    for (int k = 0; k < RING; k++) begin
      ring_item[k].cycle = -1;
      ring_cycle[k] = -1;
      ring_result[k].delete();
    end
    queue.delete();
    beat.delete();
    beat_valid  = 1'b0;
    lost_expect = 0;
    count_model = '0;
  endfunction

  // drive cycle now
  function automatic void drive();
    int b;
    now++;
    rst_n = reset_left == 0;
    if (reset_left > 0) reset_left--;
    b = now - TRACK_AT;
    if (rst_n) begin
      generate_cycle(b);
      track = ring_item[b%RING].track;
      close = ring_item[b%RING].close;
    end else begin
      track = '0;
      close = '0;
    end
    b = now - HIT_AT;
    hit = (ring_item[b%RING].cycle == b) ? ring_item[b%RING].hit : '0;

    count_clear = '0;
    count_clear_all = 1'b0;
    if ($urandom_range(999, 0) < clear_pct) begin
      count_clear = SIG_NUM_MAX'({$urandom(), $urandom()});
      clears++;
    end
    if ($urandom_range(9999, 0) < clear_pct) count_clear_all = 1'b1;

    if (stall_left > 0) begin
      tready = 1'b0;
      stall_left--;
    end else begin
      tready = $urandom_range(99, 0) < ready_pct;
    end
  endfunction

  // check cycle now at its closing edge
  function automatic void check();
    if (!rst_n) begin
      if (tvalid) error("tvalid during reset");
      reset_model();
    end else begin
      check_push();
      check_counters();
      check_stream();
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      drive();
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      check();
    end
  end

  // results leave the accumulator at c + 7, packed in sequence order
  function automatic void check_push();
    int          b;
    int          n;
    int          matched;
    int          mac_err;
    pss_result_t expected;
    b = now - PUSH_AT;
    n = (ring_cycle[b%RING] == b) ? ring_result[b%RING].size() : 0;
    if (int'(push_num) != n) error($sformatf("push_num %0d, expected %0d", push_num, n));
    matched = 0;
    mac_err = 0;
    for (int k = 0; k < n && k < int'(push_num); k++) begin
      expected = ring_result[b%RING][k];
      if (push_data[k] != expected) begin
        error($sformatf("result %0d of cycle %0d is %h, expected %h", k, b, push_data[k], expected
              ));
      end
      matched += int'(expected.match != '0);
      mac_err += int'(expected.mac_err);
    end
    if (int'(frames_num) != n || int'(matched_num) != matched || int'(mac_err_num) != mac_err) begin
      error($sformatf(
            "events %0d %0d %0d, expected %0d %0d %0d",
            frames_num,
            matched_num,
            mac_err_num,
            n,
            matched,
            mac_err
            ));
    end
  endfunction

  // signature counters count at c + 8, clear then count
  function automatic void check_counters();
    int b;
    for (int i = 0; i < SIG_NUM_MAX; i++) begin
      if (sig_count[i] != count_model[i]) begin
        error($sformatf("counter %0d is %0d, expected %0d", i, sig_count[i], count_model[i]));
      end
    end
    b = now - PUSH_AT;
    for (int i = 0; i < SIG_NUM; i++) begin
      if (count_clear_all || count_clear[i]) count_model[i] = '0;
      if (ring_cycle[b%RING] == b) begin
        count_model[i] = count_model[i] + SIG_CNT_W'(ring_inc[b%RING][i]);
      end
    end
  endfunction

  // Queue from the microarchitecture: a result formed in cycle c reaches the
  // queue in c + 8 and is lost when the results held at the start of that
  // cycle and those ahead of it in the cycle fill the capacity. A beat loads
  // the four oldest held results whenever the stream register is free or
  // taken.
  function automatic void check_stream();
    int      b;
    int      held;
    int      kept;
    int      lost;
    int      n;
    queued_t entry;

    // beat on the port
    n = beat.size();
    if (tvalid != beat_valid) error($sformatf("tvalid %0d, expected %0d", tvalid, beat_valid));
    if (tlast !== 1'b1) error("tlast low");
    if (tvalid) begin
      for (int slot = 0; slot < AXIS_SLOTS; slot++) begin
        logic [SLOT_BYTES-1:0] keep;
        keep = (slot < n) ? '1 : '0;
        if (tkeep[slot*SLOT_BYTES+:SLOT_BYTES] != keep)
          error($sformatf("tkeep %h with %0d results", tkeep, n));
        if (slot < n && tdata[slot*RESULT_W+:RESULT_W] != beat[slot].result) begin
          error($sformatf(
                "slot %0d holds %h, expected seq %0d",
                slot,
                tdata[slot*RESULT_W+:RESULT_W],
                beat[slot].result.seq
                ));
        end
      end
    end

    // losses of the last cycle
    if (int'(lost_num) != lost_expect)
      error($sformatf("lost %0d, expected %0d", lost_num, lost_expect));
    lost_total += int'(lost_num);

    // arrivals of this cycle, decided lost_before the pops
    held = queue.size();
    kept = 0;
    lost = 0;
    b = now - QUEUE_AT;
    if (ring_cycle[b%RING] == b) begin
      foreach (ring_result[b%RING][k]) begin
        if (held + kept < CAPACITY) kept++;
        else lost++;
      end
    end

    // beat load from the results held at the start of the cycle
    if (!tvalid || tready) begin
      n = (held < AXIS_SLOTS) ? held : AXIS_SLOTS;
      beat.delete();
      for (int k = 0; k < n; k++) begin
        entry = queue.pop_front();
        beat.push_back(entry);
        if (now + 1 - entry.cycle < latency_min) latency_min = now + 1 - entry.cycle;
        if (now + 1 - entry.cycle > latency_max) latency_max = now + 1 - entry.cycle;
        if (entry.timed && now + 1 - entry.cycle != LATENCY) begin
          error($sformatf("seq %0d left after %0d cycles", entry.result.seq, now + 1 - entry.cycle
                ));
        end
        timed_total += int'(entry.timed);
      end
      shown_total += n;
      beat_valid = n != 0;
    end

    for (int k = 0; k < kept; k++) begin
      entry.result = ring_result[b%RING][k];
      entry.cycle  = b;
      entry.timed  = ring_timed[b%RING];
      queue.push_back(entry);
    end
    lost_expect = lost;
    lost_model += lost;
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    mode = MODE_IDLE;
    ready_pct = 100;
    run(PUSH_AT + CAPACITY / AXIS_SLOTS + 20);
  endtask

  // lost results of one stall of the given length in steady traffic
  task automatic stall_run(mode_e traffic, int lead, int cycles, output int lost);
    int lost_before;
    drain();
    lost_before = lost_total;
    mode = traffic;
    line_step = 0;
    ready_pct = 100;
    run(lead);
    stall_left = cycles;
    run(cycles);
    run(CAPACITY / 2);
    drain();
    lost = lost_total - lost_before;
  endtask

  task automatic reset_pulse(int cycles);
    reset_left = cycles;
    run(cycles);
  endtask

  initial begin
    int seed;
    int lost;
    int line_pass;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    now = 2 * RING;
    errors = 0;
    frames_total = 0;
    five_cycles = 0;
    spanning = 0;
    lost_total = 0;
    lost_model = 0;
    shown_total = 0;
    timed_total = 0;
    found_total = 0;
    clears = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    mode = MODE_IDLE;
    ready_pct = 100;
    stall_left = 0;
    five_pct = 0;
    clear_pct = 0;
    line_step = 0;
    timed_phase = 1'b0;
    tready = 1'b1;
    reset_model();
    reset_left = 4;
    run(4);

    // latency with a ready consumer and at most four results a cycle
    mode = MODE_RANDOM;
    timed_phase = 1'b1;
    run(3000);
    timed_phase = 1'b0;
    drain();

    // five results a cycle, counter clears, a consumer that stalls at random
    mode = MODE_RANDOM;
    five_pct = 10;
    clear_pct = 20;
    ready_pct = 70;
    run(4000);

    // reset in mid-traffic, traffic again in the first cycle after it
    reset_pulse(3);
    run(2000);

    // a long stall up to loss, then recovery
    ready_pct  = 100;
    stall_left = 900;
    run(3000);
    clear_pct = 0;
    five_pct  = 0;
    drain();

    // stall absorbed at four results a cycle
    stall_run(MODE_FOUR, 40, STALL_FOUR, lost);
    $display("four a cycle, stall %0d: %0d lost", STALL_FOUR, lost);
    if (lost != 0) error("loss inside the stated stall at four results a cycle");
    stall_run(MODE_FOUR, 40, STALL_FOUR + 1, lost);
    $display("four a cycle, stall %0d: %0d lost", STALL_FOUR + 1, lost);
    if (lost == 0) error("no loss past the stated stall at four results a cycle");

    // stall absorbed at 64-byte line rate, at every phase of the frame pattern
    line_pass = 0;
    for (int phase = 0; phase < LINE_CYCLES; phase++) begin
      stall_run(MODE_LINE, 40 + phase, STALL_LINE, lost);
      if (lost != 0)
        error($sformatf("loss inside the stated stall at line rate, phase %0d", phase));
      stall_run(MODE_LINE, 40 + phase, STALL_LINE + 1, lost);
      line_pass += int'(lost == 0);
      stall_run(MODE_LINE, 40 + phase, STALL_LINE + 2, lost);
      if (lost == 0)
        error($sformatf("no loss past the stated stall at line rate, phase %0d", phase));
    end
    $display("line rate, stall %0d: no loss at %0d of %0d phases", STALL_LINE + 1, line_pass,
             LINE_CYCLES);

    drain();
    if (queue.size() != 0 || beat_valid) error("results left behind");
    if (lost_total != lost_model) error("lost count differs from the model");
    if (frames_total < 20000 || five_cycles < 50 || spanning < 100 || lost_total == 0 ||
        timed_total < 2000 || found_total < 1000 || clears < 10) begin
      error("too little traffic of some kind to test the units");
    end

    $display(
        "gec_pss_acc_tb SIG_NUM=%0d seed=%0d: %0d frames, %0d five-result cycles, %0d frames past four segments, %0d with a first match, %0d shown, %0d lost, %0d timed, latency %0d to %0d, %0d clears, %0d errors",
        SIG_NUM, seed, frames_total, five_cycles, spanning, found_total, shown_total, lost_total,
        timed_total, latency_min, latency_max, clears, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
