module gec_ing_hq
  import gec_pkg::*;
#(
    parameter int HQ_NUM = HQ_DEPTH,
    parameter int CAP_PORT_NUM = SEG_NUM + 1,
    localparam int ENTRY_W = (HQ_NUM > 1) ? $clog2(HQ_NUM) : 1,
    localparam int COUNT_W = $clog2(HQ_NUM + 1),
    localparam int SLOT_NUM = WIN_BYTES / SEG_BYTES,
    localparam int SLOT_W = $clog2(SLOT_NUM),
    localparam int REC_IDX_W = $clog2(REC_DEPTH)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input time_t i_now,

    // allocation
    output logic [COUNT_W-1:0] o_used,
    output logic [ENTRY_W-1:0] o_tail,
    input  logic [        2:0] i_push_num,

    // tokens
    input logic i_tok_req,
    input seq_t i_tok_seq,

    // window writes
    input logic [SEG_NUM-1:0]              i_data_en,
    input logic [SEG_NUM-1:0][ENTRY_W-1:0] i_data_entry,
    input logic [SEG_NUM-1:0][ SLOT_W-1:0] i_data_slot,
    input logic [SEG_NUM-1:0][  SEG_W-1:0] i_data,

    // entry set-up at sop
    input logic [SEG_NUM-1:0]                i_sop_en,
    input logic [SEG_NUM-1:0][  ENTRY_W-1:0] i_sop_entry,
    input seq_t [SEG_NUM-1:0]                i_sop_seq,
    input logic [SEG_NUM-1:0][REC_IDX_W-1:0] i_sop_rec,
    input logic [        2:0]                i_commit_num,

    // capture end
    input logic  [CAP_PORT_NUM-1:0]              i_cap_en,
    input logic  [CAP_PORT_NUM-1:0][ENTRY_W-1:0] i_cap_entry,
    input time_t [CAP_PORT_NUM-1:0]              i_cap_time,
    input cap_t  [CAP_PORT_NUM-1:0]              i_cap_len,
    input logic  [CAP_PORT_NUM-1:0]              i_cap_longer,

    // lanes
    output lane_in_t [LANE_NUM-1:0]            o_lane_in,
    output logic     [LANE_NUM-1:0][WIN_W-1:0] o_lane_window,

    // record updates
    output logic [LANE_NUM-1:0]                o_disp_en,
    output logic [LANE_NUM-1:0][REC_IDX_W-1:0] o_disp_rec,
    output logic [LANE_NUM-1:0]                o_disp_aged,
    output logic [LANE_NUM-1:0]                o_disp_lane,
    output logic [         1:0]                o_age_num
);

  // a frame is ready when D >= t + CAPTURE_LAT and aged when D > t + AGE_LIMIT + CAPTURE_LAT,
  // with entry times taken one cycle after the bus cycle t
  localparam int READY_AGE = CAPTURE_LAT - 1;
  localparam int AGED_AGE = AGE_LIMIT + CAPTURE_LAT;

  // storage banks by entry index modulo the bank count
  localparam int SEG_IDX_W = $clog2(SEG_NUM);
  localparam int BANK_NUM = SEG_NUM;
  localparam int BANK_W = $clog2(BANK_NUM);
  localparam int ROW_NUM = HQ_NUM / BANK_NUM;
  localparam int ROW_W = (ROW_NUM > 1) ? $clog2(ROW_NUM) : 1;
  localparam int CAP_BANK_NUM = (HQ_NUM > SEG_NUM) ? 2 * SEG_NUM : SEG_NUM;
  localparam int CAP_BANK_W = $clog2(CAP_BANK_NUM);
  localparam int CAP_ROW_NUM = HQ_NUM / CAP_BANK_NUM;
  localparam int CAP_ROW_W = (CAP_ROW_NUM > 1) ? $clog2(CAP_ROW_NUM) : 1;

  // window banks
  logic     [    BANK_NUM-1:0][  ROW_NUM-1:0][ SLOT_NUM-1:0][SEG_W-1:0] window_r;
  logic     [    BANK_NUM-1:0][    ROW_W-1:0]                           data_row;
  logic     [    BANK_NUM-1:0][ SLOT_NUM-1:0]                           data_slot_en;
  logic     [    BANK_NUM-1:0][ SLOT_NUM-1:0][SEG_IDX_W-1:0]            data_port;
  logic     [    BANK_NUM-1:0][ SLOT_NUM-1:0][    SEG_W-1:0]            data_bus;
  logic     [    BANK_NUM-1:0][    WIN_W-1:0]                           bank_window;

  // sop write bus of each bank
  logic     [    BANK_NUM-1:0]                                          sop_bus_en;
  logic     [    BANK_NUM-1:0][    ROW_W-1:0]                           sop_bus_row;
  seq_t     [    BANK_NUM-1:0]                                          sop_bus_seq;
  logic     [    BANK_NUM-1:0][REC_IDX_W-1:0]                           sop_bus_rec;

  // the open frame's capture end can meet the captures of four new frames, so these fields
  // have twice as many banks to keep five consecutive entries apart
  logic     [CAP_BANK_NUM-1:0]                                          cap_bus_en;
  logic     [CAP_BANK_NUM-1:0][CAP_ROW_W-1:0]                           cap_bus_row;
  time_t    [CAP_BANK_NUM-1:0]                                          cap_bus_time;
  cap_t     [CAP_BANK_NUM-1:0]                                          cap_bus_len;
  logic     [CAP_BANK_NUM-1:0]                                          cap_bus_longer;

  // entry fields
  logic     [      HQ_NUM-1:0]                                          entry_tvalid_r;
  time_t    [      HQ_NUM-1:0]                                          entry_time;
  seq_t     [      HQ_NUM-1:0]                                          entry_seq;
  logic     [      HQ_NUM-1:0][REC_IDX_W-1:0]                           entry_rec;
  cap_t     [      HQ_NUM-1:0]                                          entry_cap_len;
  logic     [      HQ_NUM-1:0]                                          entry_longer;

  // queue pointers
  logic     [     ENTRY_W-1:0]                                          head_r;
  logic     [     ENTRY_W-1:0]                                          tail_r;
  logic     [     COUNT_W-1:0]                                          used_r;
  logic     [     COUNT_W-1:0]                                          visible_r;

  // pending token
  logic                                                                 tok_pend_r;
  logic     [     COUNT_W-1:0]                                          tok_ahead_r;
  seq_t                                                                 tok_seq_r;

  // dispatch decision
  logic     [      HQ_NUM-1:0]                                          entry_ready;
  logic     [      HQ_NUM-1:0]                                          entry_aged_r;
  logic     [      HQ_NUM-1:0]                                          time_set;
  time_t    [      HQ_NUM-1:0]                                          entry_age_next;
  logic     [      HQ_NUM-1:0]                                          time_clear;
  logic     [     ENTRY_W-1:0]                                          head_next_r;
  logic     [     ENTRY_W-1:0]                                          head_after;
  logic     [             2:0][  COUNT_W-1:0]                           used_step;
  logic     [             2:0][  COUNT_W-1:0]                           visible_step;
  logic     [             2:0][  COUNT_W-1:0]                           ahead_step;
  logic                                                                 tok_go;
  logic     [             1:0]                                          cand_ok;
  logic     [             1:0]                                          cand_aged;
  logic     [             1:0]                                          cand_ready;
  logic     [             1:0]                                          leave;
  logic     [             1:0]                                          send;
  logic     [             1:0]                                          pop_num;
  logic     [             1:0]                                          age_num;

  // dispatch register
  logic                                                                 x_tok_r;
  seq_t                                                                 x_tok_seq_r;
  logic     [    LANE_NUM-1:0]                                          x_lane_en_r;
  logic     [    LANE_NUM-1:0][  ENTRY_W-1:0]                           x_lane_entry_r;
  logic     [             1:0]                                          x_leave_r;
  logic     [             1:0][  ENTRY_W-1:0]                           x_leave_entry_r;
  logic     [             1:0]                                          x_leave_aged_r;
  logic     [             1:0]                                          x_leave_lane_r;
  logic     [             1:0]                                          x_age_num_r;
  logic     [    BANK_NUM-1:0][    ROW_W-1:0]                           x_bank_row_r;

  lane_in_t [    LANE_NUM-1:0]                                          lane_in_nxt;

  function automatic logic [ENTRY_W-1:0] entry_inc(input logic [ENTRY_W-1:0] entry);
    if (32'(entry) == HQ_NUM - 1) return '0;
    return entry + ENTRY_W'(1);
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [ENTRY_W-1:0] entry);
    return ROW_W'(entry >> BANK_W);
  endfunction

  // window write buses. the entries written in one cycle are consecutive, so each bank
  // takes at most one of them
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      data_row[b]     = '0;
      data_slot_en[b] = '0;
      data_port[b]    = '0;
      for (int k = 0; k < SEG_NUM; k++) begin
        if (i_data_en[k] && 32'(i_data_entry[k][BANK_W-1:0]) == b) begin
          data_row[b]                     = row_of(i_data_entry[k]);
          data_slot_en[b][i_data_slot[k]] = 1'b1;
          data_port[b][i_data_slot[k]]    = SEG_IDX_W'(k);
        end
      end
      for (int s = 0; s < SLOT_NUM; s++) data_bus[b][s] = i_data[data_port[b][s]];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int r = 0; r < ROW_NUM; r++) begin
        for (int s = 0; s < SLOT_NUM; s++) begin
          if (data_slot_en[b][s] && 32'(data_row[b]) == r) window_r[b][r][s] <= data_bus[b][s];
        end
      end
    end
  end

  // sop and capture end write buses
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      sop_bus_en[b]  = 1'b0;
      sop_bus_row[b] = '0;
      sop_bus_seq[b] = '0;
      sop_bus_rec[b] = '0;
      for (int k = 0; k < SEG_NUM; k++) begin
        if (i_sop_en[k] && 32'(i_sop_entry[k][BANK_W-1:0]) == b) begin
          sop_bus_en[b]  = 1'b1;
          sop_bus_row[b] = row_of(i_sop_entry[k]);
          sop_bus_seq[b] = i_sop_seq[k];
          sop_bus_rec[b] = i_sop_rec[k];
        end
      end
    end

    for (int c = 0; c < CAP_BANK_NUM; c++) begin
      cap_bus_en[c]     = 1'b0;
      cap_bus_row[c]    = '0;
      cap_bus_time[c]   = '0;
      cap_bus_len[c]    = '0;
      cap_bus_longer[c] = 1'b0;
      for (int p = 0; p < CAP_PORT_NUM; p++) begin
        if (i_cap_en[p] && 32'(CAP_BANK_W'(i_cap_entry[p])) == c) begin
          cap_bus_en[c]     = 1'b1;
          cap_bus_row[c]    = CAP_ROW_W'(i_cap_entry[p] >> CAP_BANK_W);
          cap_bus_time[c]   = i_cap_time[p];
          cap_bus_len[c]    = i_cap_len[p];
          cap_bus_longer[c] = i_cap_longer[p];
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int r = 0; r < ROW_NUM; r++) begin
        time_clear[r*BANK_NUM+b] = sop_bus_en[b] && 32'(sop_bus_row[b]) == r;
      end
    end
    for (int c = 0; c < CAP_BANK_NUM; c++) begin
      for (int r = 0; r < CAP_ROW_NUM; r++) begin
        time_set[r*CAP_BANK_NUM+c] = cap_bus_en[c] && 32'(cap_bus_row[c]) == r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int r = 0; r < ROW_NUM; r++) begin
        if (time_clear[r*BANK_NUM+b]) begin
          entry_seq[r*BANK_NUM+b] <= sop_bus_seq[b];
          entry_rec[r*BANK_NUM+b] <= sop_bus_rec[b];
        end
      end
    end
    for (int c = 0; c < CAP_BANK_NUM; c++) begin
      for (int r = 0; r < CAP_ROW_NUM; r++) begin
        if (time_set[r*CAP_BANK_NUM+c]) begin
          entry_time[r*CAP_BANK_NUM+c]    <= cap_bus_time[c];
          entry_cap_len[r*CAP_BANK_NUM+c] <= cap_bus_len[c];
          entry_longer[r*CAP_BANK_NUM+c]  <= cap_bus_longer[c];
        end
      end
    end
  end

  // entry ages
  always_comb begin
    for (int e = 0; e < HQ_NUM; e++) begin
      entry_age_next[e] = i_now + time_t'(1) - entry_time[e];
    end
  end

  // the capture end can fall in the sop cycle, so a set wins over the clear. the age flag is
  // formed one cycle ahead, and a written entry is far from its age limit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_tvalid_r <= '0;
      entry_aged_r   <= '0;
    end else begin
      for (int e = 0; e < HQ_NUM; e++) begin
        if (time_set[e]) entry_tvalid_r[e] <= 1'b1;
        else if (time_clear[e]) entry_tvalid_r[e] <= 1'b0;
        entry_aged_r[e] <= entry_tvalid_r[e] && !time_set[e] && !time_clear[e]
            && 32'(entry_age_next[e]) >= AGED_AGE;
      end
    end
  end

  // the capture end is written so that it becomes visible CAPTURE_LAT cycles after t, so an
  // entry with a valid time is always ready
  assign entry_ready = entry_tvalid_r;

  // dispatch
  always_comb begin
    tok_go = tok_pend_r && tok_ahead_r == '0;

    // with a token pending only the frames ahead of it are candidates, so none when it goes
    cand_ok[0] = visible_r > COUNT_W'(0) && (!tok_pend_r || tok_ahead_r > COUNT_W'(0));
    cand_ok[1] = visible_r > COUNT_W'(1) && (!tok_pend_r || tok_ahead_r > COUNT_W'(1));
    cand_aged[0] = entry_aged_r[head_r];
    cand_aged[1] = entry_aged_r[head_next_r];
    cand_ready[0] = entry_ready[head_r];
    cand_ready[1] = entry_ready[head_next_r];
    leave[0] = cand_ok[0] && (cand_aged[0] || cand_ready[0]);
    leave[1] = leave[0] && cand_ok[1] && (cand_aged[1] || cand_ready[1]);
    send = leave & ~cand_aged;
    pop_num = 2'(leave[0]) + 2'(leave[1]);
    age_num = 2'(leave[0] && cand_aged[0]) + 2'(leave[1] && cand_aged[1]);
  end

  // pointer steps for every number of departures
  always_comb begin
    head_after = entry_inc(head_next_r);
    for (int p = 0; p < 3; p++) begin
      used_step[p]    = used_r + COUNT_W'(i_push_num) - COUNT_W'(p);
      visible_step[p] = visible_r + COUNT_W'(i_commit_num) - COUNT_W'(p);
      ahead_step[p]   = tok_ahead_r - COUNT_W'(p);
    end
  end

  // queue pointers and token
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      head_next_r <= entry_inc('0);
      tail_r      <= '0;
      used_r      <= '0;
      visible_r   <= '0;
      tok_pend_r  <= 1'b0;
      tok_ahead_r <= '0;
      tok_seq_r   <= '0;
    end else begin
      if (leave[1]) begin
        head_r      <= head_after;
        head_next_r <= entry_inc(head_after);
      end else if (leave[0]) begin
        head_r      <= head_next_r;
        head_next_r <= head_after;
      end

      if (32'(tail_r) + 32'(i_push_num) >= HQ_NUM) begin
        tail_r <= ENTRY_W'(32'(tail_r) + 32'(i_push_num) - HQ_NUM);
      end else begin
        tail_r <= tail_r + ENTRY_W'(i_push_num);
      end

      used_r    <= used_step[pop_num];
      visible_r <= visible_step[pop_num];

      if (i_tok_req) begin
        tok_pend_r  <= 1'b1;
        tok_ahead_r <= used_step[pop_num];
        tok_seq_r   <= i_tok_seq;
      end else if (tok_go) begin
        tok_pend_r <= 1'b0;
      end else if (tok_pend_r) begin
        tok_ahead_r <= ahead_step[pop_num];
      end
    end
  end

  // dispatch register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_tok_r     <= 1'b0;
      x_lane_en_r <= '0;
      x_leave_r   <= '0;
      x_age_num_r <= '0;
    end else begin
      x_tok_r     <= tok_go;
      x_lane_en_r <= {send[0] && send[1], send[0] || send[1]};
      x_leave_r   <= leave;
      x_age_num_r <= age_num;
    end
  end

  always_ff @(posedge i_clk) begin
    x_tok_seq_r       <= tok_seq_r;
    x_lane_entry_r[0] <= send[0] ? head_r : head_next_r;
    x_lane_entry_r[1] <= head_next_r;
    x_leave_entry_r   <= {head_next_r, head_r};
    x_leave_aged_r    <= cand_aged;
    x_leave_lane_r    <= {send[0], 1'b0};
    for (int b = 0; b < BANK_NUM; b++) begin
      x_bank_row_r[b] <= (32'(head_next_r[BANK_W-1:0]) == b) ? row_of(head_next_r) : row_of(head_r);
    end
  end

  // lane outputs
  always_comb begin
    for (int l = 0; l < LANE_NUM; l++) begin
      lane_in_nxt[l].valid = x_lane_en_r[l];
      lane_in_nxt[l].tok   = x_tok_r;
      if (x_tok_r) lane_in_nxt[l].seq = x_tok_seq_r;
      else if (x_lane_en_r[l]) lane_in_nxt[l].seq = entry_seq[x_lane_entry_r[l]];
      else lane_in_nxt[l].seq = '0;
      lane_in_nxt[l].cap_len = x_lane_en_r[l] ? entry_cap_len[x_lane_entry_r[l]] : '0;
      lane_in_nxt[l].longer  = x_lane_en_r[l] && entry_longer[x_lane_entry_r[l]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lane_in <= '0;
    end else begin
      o_lane_in <= lane_in_nxt;
    end
  end

  // window reads. the lanes read entries head and head + 1, which lie in different banks, so
  // each bank reads one row
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) bank_window[b] = window_r[b][x_bank_row_r[b]];
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANE_NUM; l++) begin
      if (x_lane_en_r[l]) o_lane_window[l] <= bank_window[x_lane_entry_r[l][BANK_W-1:0]];
    end
  end

  // record updates
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      o_disp_en[j]   = x_leave_r[j];
      o_disp_rec[j]  = entry_rec[x_leave_entry_r[j]];
      o_disp_aged[j] = x_leave_aged_r[j];
      o_disp_lane[j] = x_leave_lane_r[j];
    end
  end

  assign o_used    = used_r;
  assign o_tail    = tail_r;
  assign o_age_num = x_age_num_r;

  if (HQ_NUM % CAP_BANK_NUM != 0) begin : g_size_check
    $error("queue depth %0d is not a multiple of %0d banks", HQ_NUM, CAP_BANK_NUM);
  end

  // pragma translate_off
`ifndef SYNTHESIS
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= HQ_NUM);

  a_visible_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visible_r <= used_r);

  a_ready_at_capture_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    visible_r > '0 && entry_tvalid_r[head_r]
    |-> 32'(time_t'(i_now - entry_time[head_r])) >= READY_AGE);

  a_one_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tok_req && tok_pend_r));

  a_token_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_go |-> leave == '0);

  a_token_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_pend_r |-> tok_ahead_r <= used_r);

  a_lane_token_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lane_in[0].tok |-> o_lane_in[1].tok && !o_lane_in[0].valid && !o_lane_in[1].valid);

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lane_in[1].valid |-> o_lane_in[0].valid);

  for (genvar k = 0; k < SEG_NUM; k++) begin : g_write_check
    for (genvar m = k + 1; m < SEG_NUM; m++) begin : g_pair
      a_window_write_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_data_en[k] && i_data_en[m] && i_data_entry[k] == i_data_entry[m]
          && i_data_slot[k] == i_data_slot[m]));

      a_window_bank_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_data_en[k] && i_data_en[m] && i_data_entry[k][BANK_W-1:0] == i_data_entry[m][BANK_W-1:0]
        |-> i_data_entry[k] == i_data_entry[m]);

      a_sop_bank_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_sop_en[k] && i_sop_en[m] && i_sop_entry[k][BANK_W-1:0] == i_sop_entry[m][BANK_W-1:0]));
    end
  end

  for (genvar p = 0; p < CAP_PORT_NUM; p++) begin : g_cap_check
    for (genvar m = p + 1; m < CAP_PORT_NUM; m++) begin : g_pair
      a_cap_bank_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_cap_en[p] && i_cap_en[m]
          && CAP_BANK_W'(i_cap_entry[p]) == CAP_BANK_W'(i_cap_entry[m])));
    end
  end
`endif
  // pragma translate_on

endmodule
