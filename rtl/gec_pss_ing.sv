module gec_pss_ing
  import gec_pss_pkg::*;
(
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

    // table state for new frames
    input logic                             i_active_bank,
    input logic [BANK_NUM-1:0][EPOCH_W-1:0] i_epoch,
    input logic                             i_scan_enable,

    // to compare and accumulator
    output pss_slot_t  [  SEG_NUM-1:0] o_slot,
    output pss_track_t [  SEG_NUM-1:0] o_track,
    output pss_close_t [CLOSE_NUM-1:0] o_close,
    output logic       [ BANK_NUM-1:0] o_bank_busy,

    // statistics events
    output logic [CLOSE_NUM_W-1:0] o_bus_err,
    output logic [CLOSE_NUM_W-1:0] o_discard
);

  // entry 0 is the frame open at the start of the cycle, entry k + 1 the frame whose sop is in
  // slot k
  localparam int ENTRY_W = $clog2(SEG_NUM + 1);
  localparam int SUM_W = SEG_IDX_W + 1;
  localparam int TAIL_W = CARRY_BYTES * 8;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // bus register
  logic       [    SEG_NUM-1:0]                bus_valid_r;
  logic       [    SEG_NUM-1:0]                bus_sop_r;
  logic       [    SEG_NUM-1:0]                bus_eop_r;
  logic       [    SEG_NUM-1:0][    SEG_W-1:0] bus_data_r;
  logic       [    SEG_NUM-1:0][  EMPTY_W-1:0] bus_empty_r;
  logic       [    SEG_NUM-1:0]                bus_err_r;
  logic       [    SEG_NUM-1:0][ HANDLE_W-1:0] bus_handle_r;

  // open frame, on the bus until its eop and open for scanning until it closes
  logic                                        frame_r;
  logic                                        scan_r;
  seq_t                                        open_seq_r;
  logic       [   HANDLE_W-1:0]                open_handle_r;
  logic                                        open_bank_r;
  logic       [    EPOCH_W-1:0]                open_epoch_r;
  logic                                        open_enable_r;
  logic       [  SEG_IDX_W-1:0]                open_seg_r;
  logic       [      AGE_W-1:0]                open_age_r;

  logic                                        frame_nxt;
  logic                                        scan_nxt;
  seq_t                                        open_seq_nxt;
  logic       [   HANDLE_W-1:0]                open_handle_nxt;
  logic                                        open_bank_nxt;
  logic       [    EPOCH_W-1:0]                open_epoch_nxt;
  logic                                        open_enable_nxt;
  logic       [  SEG_IDX_W-1:0]                open_seg_nxt;
  logic       [      AGE_W-1:0]                open_age_nxt;

  seq_t                                        seq_r;
  logic       [     TAIL_W-1:0]                carry_r;
  logic       [     TAIL_W-1:0]                carry_nxt;

  // frame of each slot
  logic       [    SEG_NUM-1:0]                open_before;
  entry_t     [    SEG_NUM-1:0]                owner_before;
  entry_t     [    SEG_NUM-1:0]                owner;
  entry_t     [    SEG_NUM-1:0]                rel_before;
  entry_t     [    SEG_NUM-1:0]                seg_rel;
  entry_t     [    SEG_NUM-1:0]                valid_before;
  entry_t     [    SEG_NUM-1:0]                sop_before;
  logic                                        open_end;
  entry_t                                      owner_end;
  entry_t                                      rel_end;
  entry_t                                      valid_num;
  entry_t                                      sop_num;

  // slot results
  logic                                        timeout;
  logic                                        open_live;
  sum_t       [    SEG_NUM-1:0]                open_sum;
  sum_t       [    SEG_NUM-1:0]                seg_sum;
  logic       [    SEG_NUM-1:0]                cont;
  logic       [    SEG_NUM-1:0]                discard;
  logic       [    SEG_NUM-1:0]                sop_open;
  logic       [    SEG_NUM-1:0]                live;
  logic       [    SEG_NUM-1:0]                scan;
  logic       [    SEG_NUM-1:0]                bank;
  logic       [    SEG_NUM-1:0][SEG_LEN_W-1:0] seg_bytes;
  logic       [    SEG_NUM-1:0]                eop_close;
  logic       [    SEG_NUM-1:0]                over_close;
  logic       [    SEG_NUM-1:0]                err_close;
  len_t       [    SEG_NUM-1:0]                eop_len;
  len_t       [    SEG_NUM-1:0]                err_len;
  seq_t       [    SEG_NUM-1:0]                frame_seq;
  logic       [    SEG_NUM-1:0][   TAIL_W-1:0] prefix;
  logic       [   BANK_NUM-1:0]                slot_busy;

  // closes
  logic       [  CLOSE_NUM-1:0]                ev_err;
  logic       [  CLOSE_NUM-1:0]                ev_over;
  logic       [  CLOSE_NUM-1:0]                ev_eop;
  pss_close_t [  CLOSE_NUM-1:0]                close_nxt;
  logic       [CLOSE_NUM_W-1:0]                bus_err_num;
  logic       [CLOSE_NUM_W-1:0]                discard_num;

  // output registers
  logic       [    SEG_NUM-1:0]                slot_scan_r;
  logic       [    SEG_NUM-1:0]                slot_sop_r;
  logic       [    SEG_NUM-1:0]                slot_bank_r;
  logic       [    SEG_NUM-1:0][SEG_IDX_W-1:0] slot_seg_r;
  logic       [    SEG_NUM-1:0][SEG_LEN_W-1:0] slot_bytes_r;
  logic       [    SEG_NUM-1:0][   VIEW_W-1:0] slot_view_r;
  logic       [   BANK_NUM-1:0]                slot_busy_r;
  logic       [  CLOSE_NUM-1:0]                close_valid_r;
  pss_close_t [  CLOSE_NUM-1:0]                close_r;
  logic       [CLOSE_NUM_W-1:0]                bus_err_num_r;
  logic       [CLOSE_NUM_W-1:0]                discard_num_r;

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

  // frame of each slot and its segments so far in this cycle
  always_comb begin
    logic   open_run;
    entry_t owner_run;
    entry_t rel_run;
    entry_t valid_run;
    entry_t sop_run;

    open_run  = frame_r;
    owner_run = '0;
    rel_run   = '0;
    valid_run = '0;
    sop_run   = '0;
    for (int k = 0; k < SEG_NUM; k++) begin
      open_before[k]  = open_run;
      owner_before[k] = owner_run;
      rel_before[k]   = rel_run;
      valid_before[k] = valid_run;
      sop_before[k]   = sop_run;

      if (bus_sop_r[k]) begin
        owner_run = entry_t'(k + 1);
        rel_run   = '0;
      end
      owner[k]   = owner_run;
      seg_rel[k] = rel_run;

      if (bus_valid_r[k]) begin
        rel_run   = rel_run + entry_t'(1);
        valid_run = valid_run + entry_t'(1);
      end
      if (bus_sop_r[k]) sop_run = sop_run + entry_t'(1);
      if (bus_eop_r[k]) open_run = 1'b0;
      else if (bus_sop_r[k]) open_run = 1'b1;
    end

    open_end  = open_run;
    owner_end = owner_run;
    rel_end   = rel_run;
    valid_num = valid_run;
    sop_num   = sop_run;
  end

  // slots
  assign timeout   = scan_r && open_age_r == AGE_W'(TIMEOUT_CYCLES);
  assign open_live = scan_r && !timeout;

  always_comb begin
    for (int k = 0; k < SEG_NUM; k++) begin
      open_sum[k] = sum_t'(open_seg_r) + sum_t'(valid_before[k]);
      seg_sum[k] = (owner[k] == '0) ? open_sum[k] : sum_t'(seg_rel[k]);
      cont[k] = bus_valid_r[k] && !bus_sop_r[k] && open_before[k];
      discard[k] = bus_valid_r[k] && !bus_sop_r[k] && !open_before[k];
      sop_open[k] = bus_sop_r[k] && open_before[k];

      // segments of the open frame past its first SCAN_BYTES are ignored
      live[k]      = bus_sop_r[k] || (cont[k] && (owner[k] != '0
                                                || (open_live && !open_sum[k][SUM_W-1])));
      scan[k] = live[k] && ((owner[k] == '0) ? open_enable_r : i_scan_enable);
      bank[k] = (owner[k] == '0) ? open_bank_r : i_active_bank;
      seg_bytes[k] = bus_eop_r[k] ? SEG_LEN_W'(SEG_BYTES) - SEG_LEN_W'(bus_empty_r[k])
                                  : SEG_LEN_W'(SEG_BYTES);
      frame_seq[k] = seq_r + seq_t'(sop_before[k]);

      // close events, charged to owner[k] or, for an sop, to owner_before[k]
      eop_close[k] = live[k] && bus_eop_r[k];
      over_close[k] = live[k] && !bus_eop_r[k] && seg_sum[k][SEG_IDX_W-1:0] == '1;
      err_close[k] = sop_open[k] && (owner_before[k] != '0 || (open_live && !open_sum[k][SUM_W-1]));
      eop_len[k] = len_t'({seg_sum[k], POS_IDX_W'(0)}) + len_t'(seg_bytes[k]);
      if (owner_before[k] != '0) err_len[k] = len_t'({rel_before[k], POS_IDX_W'(0)});
      else err_len[k] = len_t'({open_sum[k], POS_IDX_W'(0)});
    end
  end

  // 15 bytes ahead of each segment, from the nearest lower valid slot or the carry
  always_comb begin
    logic [TAIL_W-1:0] tail_run;

    tail_run = carry_r;
    for (int k = 0; k < SEG_NUM; k++) begin
      prefix[k] = tail_run;
      if (bus_valid_r[k]) tail_run = bus_data_r[k][SEG_W-1-:TAIL_W];
    end
    carry_nxt = tail_run;
  end

  // closes
  always_comb begin
    len_t length_eop;
    len_t length_err;
    logic mac_err;

    for (int e = 0; e < CLOSE_NUM; e++) begin
      ev_err[e]  = 1'b0;
      ev_over[e] = 1'b0;
      ev_eop[e]  = 1'b0;
      length_eop = '0;
      length_err = '0;
      mac_err    = 1'b0;
      for (int k = 0; k < SEG_NUM; k++) begin
        if (err_close[k] && owner_before[k] == entry_t'(e)) begin
          ev_err[e]  = 1'b1;
          length_err = err_len[k];
        end
        if (over_close[k] && owner[k] == entry_t'(e)) ev_over[e] = 1'b1;
        if (eop_close[k] && owner[k] == entry_t'(e)) begin
          ev_eop[e]  = 1'b1;
          length_eop = eop_len[k];
          mac_err    = bus_err_r[k];
        end
      end

      close_nxt[e] = '0;
      if (e == 0) begin
        close_nxt[e].valid   = timeout || ev_err[e] || ev_over[e] || ev_eop[e];
        close_nxt[e].seq     = open_seq_r;
        close_nxt[e].handle  = open_handle_r;
        close_nxt[e].epoch   = open_epoch_r;
        close_nxt[e].scanned = open_enable_r;
        close_nxt[e].timeout = timeout;
      end else begin
        close_nxt[e].valid   = ev_err[e] || ev_over[e] || ev_eop[e];
        close_nxt[e].seq     = frame_seq[e-1];
        close_nxt[e].handle  = bus_handle_r[e-1];
        close_nxt[e].epoch   = i_epoch[i_active_bank];
        close_nxt[e].scanned = i_scan_enable;
      end

      // time-out, then sop, then oversize, then eop
      if (close_nxt[e].timeout) begin
        close_nxt[e].length = len_t'({open_seg_r, POS_IDX_W'(0)});
      end else if (ev_err[e]) begin
        close_nxt[e].bus_err = 1'b1;
        close_nxt[e].length  = length_err;
      end else if (ev_over[e]) begin
        close_nxt[e].oversize = 1'b1;
        close_nxt[e].length   = len_t'(SCAN_BYTES);
      end else begin
        close_nxt[e].mac_err = mac_err;
        close_nxt[e].length  = length_eop;
      end
    end
  end

  // counts
  always_comb begin
    bus_err_num = '0;
    discard_num = '0;
    for (int k = 0; k < SEG_NUM; k++) begin
      bus_err_num = bus_err_num + CLOSE_NUM_W'(sop_open[k]);
      discard_num = discard_num + CLOSE_NUM_W'(discard[k]);
    end
  end

  // frame carried into the next cycle
  always_comb begin
    frame_nxt       = open_end;
    scan_nxt        = open_end && open_live && !close_nxt[0].valid;
    open_seq_nxt    = open_seq_r;
    open_handle_nxt = open_handle_r;
    open_bank_nxt   = open_bank_r;
    open_epoch_nxt  = open_epoch_r;
    open_enable_nxt = open_enable_r;
    open_seg_nxt    = open_seg_r + SEG_IDX_W'(valid_num);
    open_age_nxt    = open_age_r + AGE_W'(1);
    for (int k = 0; k < SEG_NUM; k++) begin
      if (owner_end == entry_t'(k + 1)) begin
        scan_nxt        = open_end;
        open_seq_nxt    = frame_seq[k];
        open_handle_nxt = bus_handle_r[k];
        open_bank_nxt   = i_active_bank;
        open_epoch_nxt  = i_epoch[i_active_bank];
        open_enable_nxt = i_scan_enable;
        open_seg_nxt    = SEG_IDX_W'(rel_end);
        open_age_nxt    = AGE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r    <= 1'b0;
      scan_r     <= 1'b0;
      open_seg_r <= '0;
      open_age_r <= '0;
      seq_r      <= '0;
    end else begin
      frame_r    <= frame_nxt;
      scan_r     <= scan_nxt;
      open_seg_r <= open_seg_nxt;
      open_age_r <= open_age_nxt;
      seq_r      <= seq_r + seq_t'(sop_num);
    end
  end

  always_ff @(posedge i_clk) begin
    open_seq_r    <= open_seq_nxt;
    open_handle_r <= open_handle_nxt;
    open_bank_r   <= open_bank_nxt;
    open_epoch_r  <= open_epoch_nxt;
    open_enable_r <= open_enable_nxt;
    carry_r       <= carry_nxt;
  end

  // outputs
  always_comb begin
    slot_busy = '0;
    for (int k = 0; k < SEG_NUM; k++) begin
      if (scan[k]) slot_busy[bank[k]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_scan_r   <= '0;
      slot_sop_r    <= '0;
      slot_busy_r   <= '0;
      close_valid_r <= '0;
      bus_err_num_r <= '0;
      discard_num_r <= '0;
    end else begin
      slot_scan_r   <= scan;
      slot_sop_r    <= bus_sop_r;
      slot_busy_r   <= slot_busy;
      bus_err_num_r <= bus_err_num;
      discard_num_r <= discard_num;
      for (int e = 0; e < CLOSE_NUM; e++) begin
        close_valid_r[e] <= close_nxt[e].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    close_r <= close_nxt;
    for (int k = 0; k < SEG_NUM; k++) begin
      slot_bank_r[k]  <= bank[k];
      slot_seg_r[k]   <= seg_sum[k][SEG_IDX_W-1:0];
      slot_bytes_r[k] <= seg_bytes[k];
      slot_view_r[k]  <= {bus_data_r[k], prefix[k]};
    end
  end

  always_comb begin
    for (int k = 0; k < SEG_NUM; k++) begin
      o_slot[k].scan     = slot_scan_r[k];
      o_slot[k].bank     = slot_bank_r[k];
      o_slot[k].seg_idx  = slot_seg_r[k];
      o_slot[k].bytes    = slot_bytes_r[k];
      o_slot[k].view     = slot_view_r[k];
      o_track[k].scan    = slot_scan_r[k];
      o_track[k].sop     = slot_sop_r[k];
      o_track[k].seg_idx = slot_seg_r[k];
    end
    for (int e = 0; e < CLOSE_NUM; e++) begin
      o_close[e]       = close_r[e];
      o_close[e].valid = close_valid_r[e];
    end
  end

  // a frame in the bus register takes the active bank in this cycle, so that term cannot be
  // registered
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      o_bank_busy[b] = (|bus_sop_r && i_active_bank == 1'(b))
                    || (scan_r && open_bank_r == 1'(b))
                    || slot_busy_r[b];
    end
  end

  assign o_bus_err = bus_err_num_r;
  assign o_discard = discard_num_r;

  // pragma translate_off
`ifndef SYNTHESIS
  logic close_ordered;

  always_comb begin
    logic seen;
    seq_t last;
    seq_t step;

    close_ordered = 1'b1;
    seen          = 1'b0;
    last          = '0;
    step          = '0;
    for (int e = 0; e < CLOSE_NUM; e++) begin
      if (o_close[e].valid) begin
        step = o_close[e].seq - last;
        if (seen && (step == '0 || 32'(step) > CLOSE_NUM)) close_ordered = 1'b0;
        seen = 1'b1;
        last = o_close[e].seq;
      end
    end
  end

  a_scan_on_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_r |-> frame_r);

  a_age_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scan_r |-> open_age_r != '0 && 32'(open_age_r) <= TIMEOUT_CYCLES);

  // an open frame that does not close here is the one frame carried to the next cycle
  a_open_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_live && !close_nxt[0].valid |-> owner_end == '0 && open_end);

  for (genvar k = 0; k < SEG_NUM; k++) begin : g_slot_check
    a_new_carried :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bus_sop_r[k] && !close_nxt[k+1].valid |-> owner_end == entry_t'(k + 1) && open_end);

    a_sop_index :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_track[k].sop |-> o_track[k].seg_idx == '0);

    a_scan_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot[k].scan |-> o_bank_busy[o_slot[k].bank]);
  end

  for (genvar e = 0; e < CLOSE_NUM; e++) begin : g_close_check
    a_close_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close[e].valid |-> $onehot0(
        {o_close[e].bus_err, o_close[e].oversize, o_close[e].timeout}
    ) &&
        !(o_close[e].mac_err && (o_close[e].bus_err || o_close[e].oversize || o_close[e].timeout)));

    a_close_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_close[e].valid |-> 32'(o_close[e].length) <= SCAN_BYTES);
  end

  a_close_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_ordered);

  // a fifth close needs the open frame closed by an sop in slot 0
  a_close_num :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      close_valid_r
  ) <= SEG_NUM || (o_close[0].valid && o_close[0].bus_err));

  a_event_num :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(o_bus_err) <= SEG_NUM && 32'(o_discard) <= SEG_NUM);
`endif
  // pragma translate_on

endmodule
