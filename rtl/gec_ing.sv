module gec_ing
  import gec_pkg::*;
#(
    parameter int HQ_NUM = HQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // mac bus
    input logic [SEG_NUM-1:0]               i_seg_valid,
    input logic [SEG_NUM-1:0][   SEG_W-1:0] i_seg_data,
    input logic [SEG_NUM-1:0]               i_seg_sop,
    input logic [SEG_NUM-1:0]               i_seg_eop,
    input logic [SEG_NUM-1:0][ EMPTY_W-1:0] i_seg_empty,
    input logic [SEG_NUM-1:0]               i_seg_err,
    input logic [SEG_NUM-1:0][HANDLE_W-1:0] i_seg_handle,

    // table tokens
    input logic i_tok_req,

    // lanes
    output lane_in_t [LANE_NUM-1:0]            o_lane_in,
    output logic     [LANE_NUM-1:0][WIN_W-1:0] o_lane_window,

    // frame records
    output logic [SEG_NUM-1:0] o_rel_valid,
    output rec_t [SEG_NUM-1:0] o_rel_rec,

    output ing_ev_t o_ev
);

  localparam int ENTRY_W = (HQ_NUM > 1) ? $clog2(HQ_NUM) : 1;
  localparam int COUNT_W = $clog2(HQ_NUM + 1);
  localparam int SLOT_NUM = WIN_BYTES / SEG_BYTES;
  localparam int SLOT_W = $clog2(SLOT_NUM);
  localparam int SLOT_CNT_W = $clog2(SLOT_NUM + 1);
  localparam int SEG_LEN_W = $clog2(SEG_BYTES + 1);
  localparam int REC_IDX_W = $clog2(REC_DEPTH);
  localparam int PORT_NUM = SEG_NUM + 1;
  localparam int OPEN_PORT = SEG_NUM;
  localparam int AGE_W = 2;

  // lengths are carried unsaturated up to this width and limited to MAX_FRAME_LEN at the record
  localparam int RAW_LEN_W = LEN_W + 1;
  typedef logic [RAW_LEN_W-1:0] raw_len_t;

  // a frame without its first WIN_BYTES or its eop by this many bus cycles after its sop
  // breaks the bus rule and is closed for capture anyway, so that it cannot hold the queue
  localparam int CAPTURE_WINDOW = 2;

  // record writes of an open frame stop once they could no longer land before its release
  localparam int GATE_AGE = RELEASE_OFFSET - 3;

  // bus register
  logic     [   SEG_NUM-1:0]                bus_valid_r;
  logic     [   SEG_NUM-1:0]                bus_sop_r;
  logic     [   SEG_NUM-1:0]                bus_eop_r;
  logic     [   SEG_NUM-1:0][    SEG_W-1:0] bus_data_r;
  logic     [   SEG_NUM-1:0][  EMPTY_W-1:0] bus_empty_r;
  logic     [   SEG_NUM-1:0]                bus_err_r;
  logic     [   SEG_NUM-1:0][ HANDLE_W-1:0] bus_handle_r;

  // open frame
  logic                                     open_r;
  logic                                     open_queued_r;
  logic     [   ENTRY_W-1:0]                open_entry_r;
  logic     [ REC_IDX_W-1:0]                open_rec_r;
  logic     [SLOT_CNT_W-1:0]                open_slot_r;
  raw_len_t                                 open_len_r;
  logic                                     open_cap_r;
  time_t                                    open_time_r;
  logic                                     open_rel_r;
  logic     [     AGE_W-1:0]                open_age_r;

  logic                                     open_nxt;
  logic                                     open_queued_nxt;
  logic     [   ENTRY_W-1:0]                open_entry_nxt;
  logic     [ REC_IDX_W-1:0]                open_rec_nxt;
  logic     [SLOT_CNT_W-1:0]                open_slot_nxt;
  raw_len_t                                 open_len_nxt;
  logic                                     open_cap_nxt;
  time_t                                    open_time_nxt;
  logic                                     open_rel_nxt;
  logic     [     AGE_W-1:0]                open_age_nxt;

  // order and time
  seq_t                                     seq_r;
  logic     [ REC_IDX_W-1:0]                rec_wr_r;
  time_t                                    now_r;

  // queue state
  logic     [   COUNT_W-1:0]                hq_used;
  logic     [   ENTRY_W-1:0]                hq_tail;

  // capture results
  logic     [           2:0]                sop_num;
  logic     [           2:0]                push_num;
  logic     [           2:0]                discard_num;
  logic                                     bus_error;
  logic                                     forced;

  logic     [   SEG_NUM-1:0]                data_en;
  logic     [   SEG_NUM-1:0][  ENTRY_W-1:0] data_entry;
  logic     [   SEG_NUM-1:0][   SLOT_W-1:0] data_slot;
  logic     [   SEG_NUM-1:0]                sop_en;
  logic     [   SEG_NUM-1:0]                sop_queued;
  logic     [   SEG_NUM-1:0][  ENTRY_W-1:0] sop_entry;
  seq_t     [   SEG_NUM-1:0]                sop_seq;
  logic     [   SEG_NUM-1:0][REC_IDX_W-1:0] sop_rec;
  handle_t  [   SEG_NUM-1:0]                sop_handle;
  logic     [  PORT_NUM-1:0]                cap_en;
  logic     [  PORT_NUM-1:0][  ENTRY_W-1:0] cap_entry;
  cap_t     [  PORT_NUM-1:0]                cap_len;
  logic     [  PORT_NUM-1:0]                cap_longer;
  logic     [  PORT_NUM-1:0]                len_en;
  logic     [  PORT_NUM-1:0][REC_IDX_W-1:0] len_rec;
  raw_len_t [  PORT_NUM-1:0]                len_length;
  logic     [  PORT_NUM-1:0]                len_mac_err;
  logic     [  PORT_NUM-1:0]                len_complete;
  logic     [  PORT_NUM-1:0]                len_tvalid;
  time_t    [  PORT_NUM-1:0]                len_time;
  time_t    [  PORT_NUM-1:0]                cap_time;

  logic     [   SEG_NUM-1:0]                seg_carried;
  logic     [   SEG_NUM-1:0][          2:0] seg_count;

  // write stage
  logic     [           2:0]                w_sop_num_r;
  logic     [           2:0]                w_push_num_r;
  logic     [   SEG_NUM-1:0]                w_data_en_r;
  logic     [   SEG_NUM-1:0][  ENTRY_W-1:0] w_data_entry_r;
  logic     [   SEG_NUM-1:0][   SLOT_W-1:0] w_data_slot_r;
  logic     [   SEG_NUM-1:0][    SEG_W-1:0] w_data_r;
  logic     [   SEG_NUM-1:0]                w_sop_en_r;
  logic     [   SEG_NUM-1:0]                w_sop_queued_r;
  logic     [   SEG_NUM-1:0][  ENTRY_W-1:0] w_sop_entry_r;
  seq_t     [   SEG_NUM-1:0]                w_sop_seq_r;
  logic     [   SEG_NUM-1:0][REC_IDX_W-1:0] w_sop_rec_r;
  handle_t  [   SEG_NUM-1:0]                w_sop_handle_r;
  logic     [  PORT_NUM-1:0]                w_cap_en_r;
  logic     [  PORT_NUM-1:0][  ENTRY_W-1:0] w_cap_entry_r;
  time_t    [  PORT_NUM-1:0]                w_cap_time_r;
  cap_t     [  PORT_NUM-1:0]                w_cap_len_r;
  logic     [  PORT_NUM-1:0]                w_cap_longer_r;
  logic     [  PORT_NUM-1:0]                w_len_en_r;
  logic     [  PORT_NUM-1:0][REC_IDX_W-1:0] w_len_rec_r;
  raw_len_t [  PORT_NUM-1:0]                w_len_length_r;
  logic     [  PORT_NUM-1:0]                w_len_mac_err_r;
  logic     [  PORT_NUM-1:0]                w_len_complete_r;
  logic     [  PORT_NUM-1:0]                w_len_tvalid_r;
  time_t    [  PORT_NUM-1:0]                w_len_time_r;
  cause_e   [   SEG_NUM-1:0]                w_sop_cause;

  // dispatch to records
  logic     [  LANE_NUM-1:0]                disp_en;
  logic     [  LANE_NUM-1:0][REC_IDX_W-1:0] disp_rec;
  logic     [  LANE_NUM-1:0]                disp_aged;
  logic     [  LANE_NUM-1:0]                disp_lane;
  logic     [           1:0]                age_num;

  function automatic logic [ENTRY_W-1:0] entry_add(input logic [ENTRY_W-1:0] entry,
                                                   input logic [2:0] inc);
    if (32'(entry) + 32'(inc) >= HQ_NUM) return ENTRY_W'(32'(entry) + 32'(inc) - HQ_NUM);
    return entry + ENTRY_W'(inc);
  endfunction

  function automatic logic [REC_IDX_W-1:0] rec_add(input logic [REC_IDX_W-1:0] idx,
                                                   input logic [2:0] inc);
    if (32'(idx) + 32'(inc) >= REC_DEPTH) return REC_IDX_W'(32'(idx) + 32'(inc) - REC_DEPTH);
    return idx + REC_IDX_W'(inc);
  endfunction

  // bus register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_valid_r <= '0;
      bus_sop_r   <= '0;
      bus_eop_r   <= '0;
    end else begin
      bus_valid_r <= i_seg_valid;
      bus_sop_r   <= i_seg_sop & i_seg_valid;
      bus_eop_r   <= i_seg_eop & i_seg_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    bus_data_r   <= i_seg_data;
    bus_empty_r  <= i_seg_empty;
    bus_err_r    <= i_seg_err;
    bus_handle_r <= i_seg_handle;
  end

  // frame of each segment: carried in from earlier cycles or started here, and its segment count
  // in this cycle up to and including the segment
  always_comb begin
    for (int k = 0; k < SEG_NUM; k++) begin
      seg_carried[k] = 1'b1;
      seg_count[k]   = '0;
      for (int j = 0; j <= k; j++) begin
        if (bus_valid_r[j] && bus_sop_r[j]) begin
          seg_carried[k] = 1'b0;
          seg_count[k]   = '0;
        end
        if (bus_valid_r[j]) seg_count[k] = seg_count[k] + 3'd1;
      end
    end
  end

  // capture
  always_comb begin
    logic     [   SEG_NUM-1:0] has_next;
    logic     [   SEG_NUM-1:0] next_sop;
    logic                      later_valid;
    logic                      later_sop;
    logic                      carry_rel;
    logic     [     AGE_W-1:0] carry_age;
    logic                      cur_open;
    logic                      cur_queued;
    logic     [   ENTRY_W-1:0] cur_entry;
    logic     [ REC_IDX_W-1:0] cur_rec;
    logic     [SLOT_CNT_W-1:0] cur_slot;
    logic     [SLOT_CNT_W-1:0] slot;
    logic     [     COUNT_W:0] free;
    raw_len_t                  length;
    raw_len_t                  cur_len;
    logic                      cur_cap;
    time_t                     cur_time;
    logic                      cur_rel;
    logic     [     AGE_W-1:0] cur_age;
    logic     [ SEG_LEN_W-1:0] seg_bytes;
    logic     [   RAW_LEN_W:0] sum;
    logic                      close_err;
    logic                      last;
    logic                      stall;

    seg_bytes   = '0;
    sum         = '0;
    slot        = '0;
    length      = '0;
    free        = (COUNT_W + 1)'(HQ_NUM) - (COUNT_W + 1)'(hq_used);
    close_err   = 1'b0;
    last        = 1'b0;
    stall       = 1'b0;

    // look-ahead to the next valid segment
    later_valid = 1'b0;
    later_sop   = 1'b0;
    for (int k = SEG_NUM - 1; k >= 0; k--) begin
      has_next[k] = later_valid;
      next_sop[k] = later_sop;
      if (bus_valid_r[k]) begin
        later_valid = 1'b1;
        later_sop   = bus_sop_r[k];
      end
    end

    carry_age    = (open_age_r == '1) ? open_age_r : open_age_r + AGE_W'(1);
    carry_rel    = open_rel_r || (open_cap_r && 32'(time_t'(now_r - open_time_r)) >= GATE_AGE);

    cur_open     = open_r;
    cur_queued   = open_queued_r;
    cur_entry    = open_entry_r;
    cur_rec      = open_rec_r;
    cur_slot     = open_slot_r;
    cur_len      = open_len_r;
    cur_cap      = open_cap_r;
    cur_time     = open_time_r;
    cur_rel      = carry_rel;
    cur_age      = carry_age;

    sop_num      = '0;
    push_num     = '0;
    discard_num  = '0;
    bus_error    = 1'b0;
    forced       = 1'b0;
    data_en      = '0;
    data_entry   = '0;
    data_slot    = '0;
    sop_en       = '0;
    sop_queued   = '0;
    sop_entry    = '0;
    sop_seq      = '0;
    sop_rec      = '0;
    sop_handle   = '0;
    cap_en       = '0;
    cap_entry    = '0;
    cap_time     = '0;
    cap_len      = '0;
    cap_longer   = '0;
    len_en       = '0;
    len_rec      = '0;
    len_length   = '0;
    len_mac_err  = '0;
    len_complete = '0;
    len_tvalid   = '0;
    len_time     = '0;

    // open frame with no segment of its own this cycle. a frame closed by a later sop becomes
    // ready in that sop's cycle, because only then is its end known
    if (open_r && later_valid && later_sop) begin
      len_en[OPEN_PORT]       = !carry_rel;
      len_rec[OPEN_PORT]      = open_rec_r;
      len_length[OPEN_PORT]   = open_len_r;
      len_mac_err[OPEN_PORT]  = 1'b1;
      len_complete[OPEN_PORT] = 1'b1;
      len_tvalid[OPEN_PORT]   = 1'b1;
      len_time[OPEN_PORT]     = open_cap_r ? open_time_r : now_r;
      cap_en[OPEN_PORT]       = open_queued_r && !open_cap_r;
      cap_entry[OPEN_PORT]    = open_entry_r;
      cap_time[OPEN_PORT]     = now_r;
      cap_len[OPEN_PORT]      = cap_t'({open_slot_r, 6'd0});
      cap_longer[OPEN_PORT]   = 1'b0;
    end else if (open_r && !later_valid && !open_cap_r && 32'(carry_age) >= CAPTURE_WINDOW) begin
      forced                = 1'b1;
      cur_cap               = 1'b1;
      cur_time              = now_r;
      len_en[OPEN_PORT]     = 1'b1;
      len_rec[OPEN_PORT]    = open_rec_r;
      len_length[OPEN_PORT] = open_len_r;
      len_tvalid[OPEN_PORT] = 1'b1;
      len_time[OPEN_PORT]   = now_r;
      cap_en[OPEN_PORT]     = open_queued_r;
      cap_entry[OPEN_PORT]  = open_entry_r;
      cap_time[OPEN_PORT]   = now_r;
      cap_len[OPEN_PORT]    = cap_t'({open_slot_r, 6'd0});
      cap_longer[OPEN_PORT] = 1'b1;
    end

    // segments in bus order. length and slot are formed from the frame's segment count in this
    // cycle rather than accumulated segment by segment, to keep the chain short
    for (int k = 0; k < SEG_NUM; k++) begin
      if (bus_valid_r[k] && bus_sop_r[k]) begin
        if (cur_open) bus_error = 1'b1;
        cur_open      = 1'b1;
        cur_queued    = (COUNT_W + 1)'(sop_num) < free;
        cur_entry     = entry_add(hq_tail, sop_num);
        cur_rec       = rec_add(rec_wr_r, sop_num);
        cur_cap       = 1'b0;
        cur_rel       = 1'b0;
        cur_age       = '0;
        sop_en[k]     = 1'b1;
        sop_queued[k] = cur_queued;
        sop_entry[k]  = cur_entry;
        sop_seq[k]    = seq_r + seq_t'(sop_num);
        sop_rec[k]    = cur_rec;
        sop_handle[k] = bus_handle_r[k];
        sop_num       = sop_num + 3'd1;
      end else if (bus_valid_r[k] && !cur_open) begin
        discard_num = discard_num + 3'd1;
      end

      if (bus_valid_r[k] && cur_open) begin
        seg_bytes = bus_eop_r[k] ? SEG_LEN_W'(SEG_BYTES) - SEG_LEN_W'(bus_empty_r[k])
                                 : SEG_LEN_W'(SEG_BYTES);
        close_err = !bus_eop_r[k] && next_sop[k];
        last = bus_eop_r[k] || !has_next[k] || next_sop[k];
        stall = !bus_eop_r[k] && !has_next[k] && 32'(cur_age) >= CAPTURE_WINDOW;

        // window slot
        slot = (seg_carried[k] ? open_slot_r : '0) + SLOT_CNT_W'(seg_count[k] - 3'd1);
        if (32'(slot) > SLOT_NUM) slot = SLOT_CNT_W'(SLOT_NUM);
        data_en[k] = cur_queued && !cur_cap;
        data_entry[k] = cur_entry;
        data_slot[k] = slot[SLOT_W-1:0];

        // length
        sum = (seg_carried[k] ? (RAW_LEN_W + 1)'(open_len_r) : '0)
            + (RAW_LEN_W + 1)'({seg_count[k], 6'd0})
            - (bus_eop_r[k] ? (RAW_LEN_W + 1)'(bus_empty_r[k]) : '0);
        length = sum[RAW_LEN_W] ? '1 : sum[RAW_LEN_W-1:0];

        // capture end
        if (!cur_cap && (32'(slot) == SLOT_NUM - 1 || bus_eop_r[k] || close_err || stall)) begin
          forced        = stall && !bus_eop_r[k] && 32'(slot) != SLOT_NUM - 1;
          cur_cap       = 1'b1;
          cur_time      = now_r;
          cap_en[k]     = cur_queued;
          cap_entry[k]  = cur_entry;
          cap_time[k]   = now_r;
          cap_len[k]    = cap_t'({slot[SLOT_W-1:0], 6'd0}) + cap_t'(seg_bytes);
          cap_longer[k] = !bus_eop_r[k] && !close_err;
        end

        // record update, once per frame and cycle
        if (last) begin
          len_en[k]       = !cur_rel;
          len_rec[k]      = cur_rec;
          len_length[k]   = length;
          len_mac_err[k]  = (bus_eop_r[k] && bus_err_r[k]) || close_err;
          len_complete[k] = bus_eop_r[k] || close_err;
          len_tvalid[k]   = cur_cap;
          len_time[k]     = cur_time;
        end

        if (32'(slot) < SLOT_NUM) slot = slot + SLOT_CNT_W'(1);
        cur_slot = slot;
        cur_len  = length;
        if (bus_eop_r[k]) cur_open = 1'b0;
      end
    end

    push_num        = ((COUNT_W + 1)'(sop_num) < free) ? sop_num : 3'(free);

    open_nxt        = cur_open;
    open_queued_nxt = cur_queued;
    open_entry_nxt  = cur_entry;
    open_rec_nxt    = cur_rec;
    open_slot_nxt   = cur_slot;
    open_len_nxt    = cur_len;
    open_cap_nxt    = cur_cap;
    open_time_nxt   = cur_time;
    open_rel_nxt    = cur_rel;
    open_age_nxt    = cur_age;
  end

  always_comb begin
    for (int k = 0; k < SEG_NUM; k++) begin
      w_sop_cause[k] = w_sop_queued_r[k] ? CAUSE_NONE : CAUSE_QFULL;
    end
  end

  // open frame and order state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      open_queued_r <= 1'b0;
      open_entry_r  <= '0;
      open_rec_r    <= '0;
      open_slot_r   <= '0;
      open_len_r    <= '0;
      open_cap_r    <= 1'b0;
      open_time_r   <= '0;
      open_rel_r    <= 1'b0;
      open_age_r    <= '0;
      seq_r         <= '0;
      rec_wr_r      <= '0;
      now_r         <= '0;
    end else begin
      open_r        <= open_nxt;
      open_queued_r <= open_queued_nxt;
      open_entry_r  <= open_entry_nxt;
      open_rec_r    <= open_rec_nxt;
      open_slot_r   <= open_slot_nxt;
      open_len_r    <= open_len_nxt;
      open_cap_r    <= open_cap_nxt;
      open_time_r   <= open_time_nxt;
      open_rel_r    <= open_rel_nxt;
      open_age_r    <= open_age_nxt;
      seq_r         <= seq_r + seq_t'(sop_num);
      rec_wr_r      <= rec_add(rec_wr_r, sop_num);
      now_r         <= now_r + time_t'(1);
    end
  end

  // write stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_sop_num_r  <= '0;
      w_push_num_r <= '0;
      w_data_en_r  <= '0;
      w_sop_en_r   <= '0;
      w_cap_en_r   <= '0;
      w_len_en_r   <= '0;
    end else begin
      w_sop_num_r  <= sop_num;
      w_push_num_r <= push_num;
      w_data_en_r  <= data_en;
      w_sop_en_r   <= sop_en;
      w_cap_en_r   <= cap_en;
      w_len_en_r   <= len_en;
    end
  end

  always_ff @(posedge i_clk) begin
    w_data_entry_r   <= data_entry;
    w_data_slot_r    <= data_slot;
    w_data_r         <= bus_data_r;
    w_sop_queued_r   <= sop_queued;
    w_sop_entry_r    <= sop_entry;
    w_sop_seq_r      <= sop_seq;
    w_sop_rec_r      <= sop_rec;
    w_sop_handle_r   <= sop_handle;
    w_cap_entry_r    <= cap_entry;
    w_cap_time_r     <= cap_time;
    w_cap_len_r      <= cap_len;
    w_cap_longer_r   <= cap_longer;
    w_len_rec_r      <= len_rec;
    w_len_length_r   <= len_length;
    w_len_mac_err_r  <= len_mac_err;
    w_len_complete_r <= len_complete;
    w_len_tvalid_r   <= len_tvalid;
    w_len_time_r     <= len_time;
  end

  gec_ing_hq #(
      .HQ_NUM      (HQ_NUM),
      .CAP_PORT_NUM(PORT_NUM)
  ) u_hq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now        (now_r),
      .o_used       (hq_used),
      .o_tail       (hq_tail),
      .i_push_num   (push_num),
      .i_tok_req    (i_tok_req),
      .i_tok_seq    (seq_r + seq_t'(sop_num)),
      .i_data_en    (w_data_en_r),
      .i_data_entry (w_data_entry_r),
      .i_data_slot  (w_data_slot_r),
      .i_data       (w_data_r),
      .i_sop_en     (w_sop_en_r & w_sop_queued_r),
      .i_sop_entry  (w_sop_entry_r),
      .i_sop_seq    (w_sop_seq_r),
      .i_sop_rec    (w_sop_rec_r),
      .i_commit_num (w_push_num_r),
      .i_cap_en     (w_cap_en_r),
      .i_cap_entry  (w_cap_entry_r),
      .i_cap_time   (w_cap_time_r),
      .i_cap_len    (w_cap_len_r),
      .i_cap_longer (w_cap_longer_r),
      .o_lane_in    (o_lane_in),
      .o_lane_window(o_lane_window),
      .o_disp_en    (disp_en),
      .o_disp_rec   (disp_rec),
      .o_disp_aged  (disp_aged),
      .o_disp_lane  (disp_lane),
      .o_age_num    (age_num)
  );

  gec_ing_rec #(
      .LEN_PORT_NUM(PORT_NUM)
  ) u_rec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_now         (now_r),
      .i_id_en       (w_sop_en_r),
      .i_id_rec      (w_sop_rec_r),
      .i_id_handle   (w_sop_handle_r),
      .i_id_cause    (w_sop_cause),
      .i_alloc_num   (sop_num),
      .i_commit_num  (w_sop_num_r),
      .i_len_en      (w_len_en_r),
      .i_len_rec     (w_len_rec_r),
      .i_len_length  (w_len_length_r),
      .i_len_mac_err (w_len_mac_err_r),
      .i_len_complete(w_len_complete_r),
      .i_len_tvalid  (w_len_tvalid_r),
      .i_len_time    (w_len_time_r),
      .i_disp_en     (disp_en),
      .i_disp_rec    (disp_rec),
      .i_disp_aged   (disp_aged),
      .i_disp_lane   (disp_lane),
      .o_rel_valid   (o_rel_valid),
      .o_rel_rec     (o_rel_rec)
  );

  // events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev <= '0;
    end else begin
      o_ev.frames_in    <= sop_num;
      o_ev.bypass_qfull <= sop_num - push_num;
      o_ev.bypass_age   <= age_num;
      o_ev.discard      <= discard_num;
      o_ev.bus_error    <= bus_error;
    end
  end

  // pragma translate_off
`ifndef SYNTHESIS
  // The bus broke its capture rule. The frame is closed for capture anyway,
  // so this reports the input and stops nothing.
  a_capture_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !forced)
  else $warning("frame capture closed at sop + %0d", CAPTURE_WINDOW);

  a_push_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_num <= sop_num && sop_num <= 3'(SEG_NUM));
`endif
  // pragma translate_on

endmodule
