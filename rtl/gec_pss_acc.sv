module gec_pss_acc
  import gec_pss_pkg::*;
#(
    parameter int SIG_NUM = SIG_NUM_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // compare results and ingress bookkeeping
    input pss_hit_t   [  SEG_NUM-1:0] i_hit,
    input pss_track_t [  SEG_NUM-1:0] i_track,
    input pss_close_t [CLOSE_NUM-1:0] i_close,

    // results in sequence order
    output logic        [CLOSE_NUM_W-1:0] o_push_num,
    output pss_result_t [  CLOSE_NUM-1:0] o_push_data,

    // events
    output logic [CLOSE_NUM_W-1:0] o_frames,
    output logic [CLOSE_NUM_W-1:0] o_matched,
    output logic [CLOSE_NUM_W-1:0] o_mac_err,

    // signature counters, entries from SIG_NUM up read zero and ignore clears
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SIG_NUM_MAX-1:0]                i_count_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_count_clear_all,
    output logic [SIG_NUM_MAX-1:0][SIG_CNT_W-1:0] o_sig_count
);

  localparam int OWNER_W = $clog2(CLOSE_NUM);
  localparam int INC_W = CLOSE_NUM_W;

  if (SIG_NUM < 1 || SIG_NUM > SIG_NUM_MAX || OFFSET_W != SEG_IDX_W + POS_IDX_W) begin : g_bad_size
    $error("gec_pss_acc needs 1 to SIG_NUM_MAX signatures and 64-byte segments");
  end

  // a frame's matches so far
  typedef struct packed {
    logic [SIG_NUM_MAX-1:0] match;
    logic                   found;
    logic [SIG_IDX_W-1:0]   first_sig;
    logic [OFFSET_W-1:0]    first_end;
  } acc_t;

  // bookkeeping delayed to the compare output
  pss_track_t  [    CMP_LAT-1:0][  SEG_NUM-1:0] track_r;
  pss_close_t  [    CMP_LAT-1:0][CLOSE_NUM-1:0] close_r;
  pss_track_t  [    SEG_NUM-1:0]                track;
  pss_close_t  [  CLOSE_NUM-1:0]                close;

  // slot ownership and per frame sums
  logic        [    SEG_NUM-1:0][  OWNER_W-1:0] owner;
  logic        [    OWNER_W-1:0]                last_owner;
  acc_t        [    SEG_NUM-1:0]                slot_acc;
  acc_t        [  CLOSE_NUM-1:0]                frame_acc;
  acc_t                                         open_r;
  acc_t                                         open_nxt;

  // formed results
  logic        [  CLOSE_NUM-1:0]                form_valid_r;
  logic        [  CLOSE_NUM-1:0]                form_valid_nxt;
  pss_result_t [  CLOSE_NUM-1:0]                form_r;
  pss_result_t [  CLOSE_NUM-1:0]                form_nxt;

  // packed results and events
  logic        [CLOSE_NUM_W-1:0]                push_num_r;
  logic        [CLOSE_NUM_W-1:0]                push_num_nxt;
  pss_result_t [  CLOSE_NUM-1:0]                push_data_r;
  pss_result_t [  CLOSE_NUM-1:0]                push_data_nxt;
  logic        [CLOSE_NUM_W-1:0]                matched_r;
  logic        [CLOSE_NUM_W-1:0]                matched_nxt;
  logic        [CLOSE_NUM_W-1:0]                mac_err_r;
  logic        [CLOSE_NUM_W-1:0]                mac_err_nxt;

  // signature counters
  logic        [    SIG_NUM-1:0][    INC_W-1:0] inc_r;
  logic        [    SIG_NUM-1:0][    INC_W-1:0] inc_nxt;
  logic        [    SIG_NUM-1:0][SIG_CNT_W-1:0] count_r;
  logic        [    SIG_NUM-1:0][SIG_CNT_W-1:0] count_nxt;

  // delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= '0;
      close_r <= '0;
    end else begin
      track_r[0] <= i_track;
      close_r[0] <= i_close;
      for (int d = 1; d < CMP_LAT; d++) begin
        track_r[d] <= track_r[d-1];
        close_r[d] <= close_r[d-1];
      end
    end
  end

  assign track = track_r[CMP_LAT-1];
  assign close = close_r[CMP_LAT-1];

  // Entry 0 is the frame open at the start of the bus cycle and owns the
  // slots before the first sop. A frame starting in slot k is entry k + 1.
  always_comb begin
    logic [OWNER_W-1:0] current;
    current = '0;
    for (int s = 0; s < SEG_NUM; s++) begin
      if (track[s].sop) begin
        current = OWNER_W'(s + 1);
      end
      owner[s] = current;
    end
    last_owner = current;
  end

  // slot contributions, nothing from an unscanned slot
  always_comb begin
    for (int s = 0; s < SEG_NUM; s++) begin
      slot_acc[s] = '0;
      if (track[s].scan) begin
        slot_acc[s].match     = i_hit[s].match;
        slot_acc[s].found     = i_hit[s].found;
        slot_acc[s].first_sig = i_hit[s].first_sig;
        slot_acc[s].first_end = {track[s].seg_idx, i_hit[s].first_pos};
      end
    end
  end

  // per frame sums, the earliest first match winning
  always_comb begin
    for (int j = 0; j < CLOSE_NUM; j++) begin
      frame_acc[j] = (j == 0) ? open_r : '0;
      for (int s = 0; s < SEG_NUM; s++) begin
        if (owner[s] == OWNER_W'(j)) begin
          frame_acc[j].match = frame_acc[j].match | slot_acc[s].match;
          if (slot_acc[s].found && !frame_acc[j].found) begin
            frame_acc[j].found     = 1'b1;
            frame_acc[j].first_sig = slot_acc[s].first_sig;
            frame_acc[j].first_end = slot_acc[s].first_end;
          end
        end
      end
    end
  end

  // the last frame of the cycle stays open, a closed one is cleared
  always_comb begin
    open_nxt = '0;
    for (int j = 0; j < CLOSE_NUM; j++) begin
      if (last_owner == OWNER_W'(j) && !close[j].valid) begin
        open_nxt = frame_acc[j];
      end
    end
  end

  // results of the closed frames
  always_comb begin
    for (int j = 0; j < CLOSE_NUM; j++) begin
      form_valid_nxt[j]    = close[j].valid;
      form_nxt[j]          = '0;
      form_nxt[j].seq      = close[j].seq;
      form_nxt[j].handle   = close[j].handle;
      form_nxt[j].length   = close[j].length;
      form_nxt[j].epoch    = close[j].epoch;
      form_nxt[j].scanned  = close[j].scanned;
      form_nxt[j].mac_err  = close[j].mac_err;
      form_nxt[j].bus_err  = close[j].bus_err;
      form_nxt[j].oversize = close[j].oversize;
      form_nxt[j].timeout  = close[j].timeout;
      if (close[j].scanned) begin
        form_nxt[j].match = frame_acc[j].match;
        form_nxt[j].found = frame_acc[j].found;
        if (frame_acc[j].found) begin
          form_nxt[j].first_sig = frame_acc[j].first_sig;
          form_nxt[j].first_end = frame_acc[j].first_end;
        end
      end
    end
  end

  // packing from entry 0, each result placed by the count of those ahead of it
  always_comb begin
    push_data_nxt = '0;
    push_num_nxt  = '0;
    matched_nxt   = '0;
    mac_err_nxt   = '0;
    for (int j = 0; j < CLOSE_NUM; j++) begin
      logic [CLOSE_NUM_W-1:0] ahead;
      ahead = '0;
      for (int i = 0; i < j; i++) begin
        ahead = ahead + CLOSE_NUM_W'(form_valid_r[i]);
      end
      for (int slot = 0; slot <= j; slot++) begin
        if (form_valid_r[j] && ahead == CLOSE_NUM_W'(slot)) begin
          push_data_nxt[slot] = push_data_nxt[slot] | form_r[j];
        end
      end
      push_num_nxt = push_num_nxt + CLOSE_NUM_W'(form_valid_r[j]);
      matched_nxt  = matched_nxt + CLOSE_NUM_W'(form_valid_r[j] && form_r[j].match != '0);
      mac_err_nxt  = mac_err_nxt + CLOSE_NUM_W'(form_valid_r[j] && form_r[j].mac_err);
    end
  end

  // counter increments one step behind the packing
  always_comb begin
    for (int i = 0; i < SIG_NUM; i++) begin
      inc_nxt[i] = '0;
      for (int j = 0; j < CLOSE_NUM; j++) begin
        inc_nxt[i] = inc_nxt[i] + INC_W'(form_valid_r[j] && form_r[j].match[i]);
      end
    end
  end

  // clear, then count
  always_comb begin
    for (int i = 0; i < SIG_NUM; i++) begin
      count_nxt[i] = ((i_count_clear_all || i_count_clear[i]) ? '0 : count_r[i]) +
          SIG_CNT_W'(inc_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      form_valid_r <= '0;
      push_num_r   <= '0;
      matched_r    <= '0;
      mac_err_r    <= '0;
      inc_r        <= '0;
      count_r      <= '0;
    end else begin
      open_r       <= open_nxt;
      form_valid_r <= form_valid_nxt;
      push_num_r   <= push_num_nxt;
      matched_r    <= matched_nxt;
      mac_err_r    <= mac_err_nxt;
      inc_r        <= inc_nxt;
      count_r      <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    form_r      <= form_nxt;
    push_data_r <= push_data_nxt;
  end

  assign o_push_num  = push_num_r;
  assign o_push_data = push_data_r;
  assign o_frames    = push_num_r;
  assign o_matched   = matched_r;
  assign o_mac_err   = mac_err_r;

  always_comb begin
    o_sig_count = '0;
    for (int i = 0; i < SIG_NUM; i++) begin
      o_sig_count[i] = count_r[i];
    end
  end

`ifndef SYNTHESIS
  // expected sequence number of the next result
  logic [SEQ_W-1:0] next_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_seq_r <= '0;
    end else begin
      next_seq_r <= next_seq_r + SEQ_W'(push_num_r);
    end
  end

  a_push_num :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push_num <= CLOSE_NUM_W'(CLOSE_NUM));

  a_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_matched <= o_frames && o_mac_err <= o_frames);

  for (genvar slot = 0; slot < CLOSE_NUM; slot++) begin : g_push_check
    // results leave in sequence order, with no frame skipped
    a_push_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CLOSE_NUM_W'(slot) < o_push_num |-> o_push_data[slot].seq == next_seq_r + SEQ_W'(slot));

    a_push_reserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CLOSE_NUM_W'(slot) < o_push_num |->
        o_push_data[slot].reserved1 == '0 && o_push_data[slot].reserved2 == '0 &&
        o_push_data[slot].reserved3 == '0);

    a_push_found :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CLOSE_NUM_W'(slot) < o_push_num && !o_push_data[slot].found |->
        o_push_data[slot].first_sig == '0 && o_push_data[slot].first_end == '0);

    a_push_unscanned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CLOSE_NUM_W'(slot) < o_push_num && !o_push_data[slot].scanned |->
        o_push_data[slot].match == '0 && !o_push_data[slot].found);

    // the first match is one of the matches
    a_push_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      CLOSE_NUM_W'(slot) < o_push_num && o_push_data[slot].found |->
        o_push_data[slot].match[o_push_data[slot].first_sig]);
  end

  // a frame's sop is in its first scanned slot, so a closed entry k + 1 had one
  for (genvar k = 0; k < SEG_NUM; k++) begin : g_close_check
    a_close_sop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close[k+1].valid && close[k+1].scanned && track[k].scan |-> track[k].sop);
  end
`endif

endmodule
