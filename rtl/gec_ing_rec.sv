module gec_ing_rec
  import gec_pkg::*;
#(
    parameter int LEN_PORT_NUM = SEG_NUM + 1,
    localparam int REC_IDX_W = $clog2(REC_DEPTH),
    localparam int REC_CNT_W = $clog2(REC_DEPTH + 1)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input time_t i_now,

    // sop writes
    input logic    [SEG_NUM-1:0]                i_id_en,
    input logic    [SEG_NUM-1:0][REC_IDX_W-1:0] i_id_rec,
    input handle_t [SEG_NUM-1:0]                i_id_handle,
    input cause_e  [SEG_NUM-1:0]                i_id_cause,
    input logic    [        2:0]                i_alloc_num,
    input logic    [        2:0]                i_commit_num,

    // length and ready time writes
    input logic  [LEN_PORT_NUM-1:0]                i_len_en,
    input logic  [LEN_PORT_NUM-1:0][REC_IDX_W-1:0] i_len_rec,
    input logic  [LEN_PORT_NUM-1:0][      LEN_W:0] i_len_length,
    input logic  [LEN_PORT_NUM-1:0]                i_len_mac_err,
    input logic  [LEN_PORT_NUM-1:0]                i_len_complete,
    input logic  [LEN_PORT_NUM-1:0]                i_len_tvalid,
    input time_t [LEN_PORT_NUM-1:0]                i_len_time,

    // dispatch and age writes
    input logic [LANE_NUM-1:0]                i_disp_en,
    input logic [LANE_NUM-1:0][REC_IDX_W-1:0] i_disp_rec,
    input logic [LANE_NUM-1:0]                i_disp_aged,
    input logic [LANE_NUM-1:0]                i_disp_lane,

    // release
    output logic [SEG_NUM-1:0] o_rel_valid,
    output rec_t [SEG_NUM-1:0] o_rel_rec
);

  // records are due in the cycle before t + RELEASE_OFFSET, and their times are taken one
  // cycle after the bus cycle t
  localparam int DUE_AGE = RELEASE_OFFSET - 2;

  // storage banks by record index. the open frame and four new ones write five consecutive
  // records in one cycle, and release reads at most eight consecutive due flags
  localparam int BANK_NUM = 2 * SEG_NUM;
  localparam int BANK_W = $clog2(BANK_NUM);
  localparam int ROW_NUM = REC_DEPTH / BANK_NUM;
  localparam int ROW_W = (ROW_NUM > 1) ? $clog2(ROW_NUM) : 1;

  // record storage
  handle_t [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_handle;
  len_t    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_length;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_mac_err;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_oversize;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_complete;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_tvalid_r;
  time_t   [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_time;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_dispatched;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_lane;
  cause_e  [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_cause;

  logic    [LEN_PORT_NUM-1:0]                len_over;
  len_t    [LEN_PORT_NUM-1:0]                len_limited;

  // sop write bus of each bank
  logic    [    BANK_NUM-1:0]                id_bus_en;
  logic    [    BANK_NUM-1:0][    ROW_W-1:0] id_bus_row;
  handle_t [    BANK_NUM-1:0]                id_bus_handle;
  cause_e  [    BANK_NUM-1:0]                id_bus_cause;

  // length write bus of each bank
  logic    [    BANK_NUM-1:0]                len_bus_en;
  logic    [    BANK_NUM-1:0][    ROW_W-1:0] len_bus_row;
  len_t    [    BANK_NUM-1:0]                len_bus_length;
  logic    [    BANK_NUM-1:0]                len_bus_over;
  logic    [    BANK_NUM-1:0]                len_bus_mac_err;
  logic    [    BANK_NUM-1:0]                len_bus_complete;
  logic    [    BANK_NUM-1:0]                len_bus_tvalid;
  time_t   [    BANK_NUM-1:0]                len_bus_time;

  // release state
  logic    [   REC_CNT_W-1:0]                used_r;
  logic    [   REC_CNT_W-1:0]                visible_r;
  seq_t                                      rel_seq_r;
  logic    [   REC_IDX_W-1:0]                cand_idx_r;

  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_due_r;
  logic    [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_new;
  time_t   [    BANK_NUM-1:0][  ROW_NUM-1:0] rec_age_ahead;
  logic    [       SEG_NUM:0][REC_IDX_W-1:0] cand_step;
  logic    [       SEG_NUM:0][  SEG_NUM-1:0] due_step;
  logic    [     SEG_NUM-1:0]                cand_due_r;
  logic    [       SEG_NUM:0][REC_CNT_W-1:0] used_step;
  logic    [       SEG_NUM:0][REC_CNT_W-1:0] visible_step;
  seq_t    [       SEG_NUM:0]                seq_step;
  logic    [     SEG_NUM-1:0]                release_now;
  logic    [             2:0]                release_num;
  rec_t    [     SEG_NUM-1:0]                release_rec;

  // bank reads at the candidates
  logic    [      BANK_W-1:0]                cand_bank;
  logic    [       ROW_W-1:0]                cand_row;
  logic    [       ROW_W-1:0]                cand_row_next;
  logic    [    BANK_NUM-1:0][    ROW_W-1:0] bank_row;
  logic    [    BANK_NUM-1:0]                bank_due;
  rec_t    [    BANK_NUM-1:0]                bank_rec;
  logic    [    BANK_NUM-1:0]                due_at;

  function automatic logic [REC_IDX_W-1:0] rec_add(input logic [REC_IDX_W-1:0] idx,
                                                   input logic [2:0] inc);
    logic [REC_IDX_W:0] sum;
    sum = {1'b0, idx} + (REC_IDX_W + 1)'(inc);
    if (32'(sum) >= REC_DEPTH) sum = sum - (REC_IDX_W + 1)'(REC_DEPTH);
    return sum[REC_IDX_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [REC_IDX_W-1:0] idx);
    return ROW_W'(idx >> BANK_W);
  endfunction

  // length limit
  always_comb begin
    for (int p = 0; p < LEN_PORT_NUM; p++) begin
      len_over[p]    = 32'(i_len_length[p]) > MAX_FRAME_LEN;
      len_limited[p] = len_over[p] ? len_t'(MAX_FRAME_LEN) : i_len_length[p][LEN_W-1:0];
    end
  end

  // write buses
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      id_bus_en[b]     = 1'b0;
      id_bus_row[b]    = '0;
      id_bus_handle[b] = '0;
      id_bus_cause[b]  = CAUSE_NONE;
      for (int k = 0; k < SEG_NUM; k++) begin
        if (i_id_en[k] && 32'(i_id_rec[k][BANK_W-1:0]) == b) begin
          id_bus_en[b]     = 1'b1;
          id_bus_row[b]    = row_of(i_id_rec[k]);
          id_bus_handle[b] = i_id_handle[k];
          id_bus_cause[b]  = i_id_cause[k];
        end
      end

      len_bus_en[b]       = 1'b0;
      len_bus_row[b]      = '0;
      len_bus_length[b]   = '0;
      len_bus_over[b]     = 1'b0;
      len_bus_mac_err[b]  = 1'b0;
      len_bus_complete[b] = 1'b0;
      len_bus_tvalid[b]   = 1'b0;
      len_bus_time[b]     = '0;
      for (int p = 0; p < LEN_PORT_NUM; p++) begin
        if (i_len_en[p] && 32'(i_len_rec[p][BANK_W-1:0]) == b) begin
          len_bus_en[b]       = 1'b1;
          len_bus_row[b]      = row_of(i_len_rec[p]);
          len_bus_length[b]   = len_limited[p];
          len_bus_over[b]     = len_over[p];
          len_bus_mac_err[b]  = i_len_mac_err[p];
          len_bus_complete[b] = i_len_complete[p];
          len_bus_tvalid[b]   = i_len_tvalid[p];
          len_bus_time[b]     = i_len_time[p];
        end
      end
    end
  end

  // record writes. dispatch writes go to any two records, so they keep their own decode
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int r = 0; r < ROW_NUM; r++) begin
        if (rec_new[b][r]) begin
          rec_handle[b][r]     <= id_bus_handle[b];
          rec_cause[b][r]      <= id_bus_cause[b];
          rec_dispatched[b][r] <= 1'b0;
          rec_lane[b][r]       <= 1'b0;
        end
        if (len_bus_en[b] && 32'(len_bus_row[b]) == r) begin
          rec_length[b][r]   <= len_bus_length[b];
          rec_mac_err[b][r]  <= len_bus_mac_err[b];
          rec_oversize[b][r] <= len_bus_over[b];
          rec_complete[b][r] <= len_bus_complete[b];
          rec_time[b][r]     <= len_bus_time[b];
        end
        for (int j = 0; j < LANE_NUM; j++) begin
          if (i_disp_en[j] && 32'(i_disp_rec[j]) == r * BANK_NUM + b) begin
            if (i_disp_aged[j]) begin
              rec_cause[b][r] <= CAUSE_AGE;
            end else begin
              rec_dispatched[b][r] <= 1'b1;
              rec_lane[b][r]       <= i_disp_lane[j];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_tvalid_r <= '0;
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        for (int r = 0; r < ROW_NUM; r++) begin
          if (len_bus_en[b] && 32'(len_bus_row[b]) == r) rec_tvalid_r[b][r] <= len_bus_tvalid[b];
        end
      end
    end
  end

  // due flags are formed two cycles ahead and picked for the next cycle's candidates, to keep
  // the wide select off the release path. a sop write starts a new frame in its slot, far from
  // due, while later writes never change a valid time, so only sop writes mask the flags
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int r = 0; r < ROW_NUM; r++) begin
        rec_age_ahead[b][r] = i_now + time_t'(2) - rec_time[b][r];
        rec_new[b][r] = id_bus_en[b] && 32'(id_bus_row[b]) == r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_due_r <= '0;
    end else begin
      for (int b = 0; b < BANK_NUM; b++) begin
        for (int r = 0; r < ROW_NUM; r++) begin
          rec_due_r[b][r] <= rec_tvalid_r[b][r] && !rec_new[b][r]
              && 32'(rec_age_ahead[b][r]) >= DUE_AGE;
        end
      end
    end
  end

  // bank reads. the candidates and the records after them are consecutive, so bank b holds
  // the one at offset b - cand_bank, in the candidate's row or the next
  always_comb begin
    cand_bank = cand_idx_r[BANK_W-1:0];
    cand_row = row_of(cand_idx_r);
    cand_row_next = (32'(cand_row) == ROW_NUM - 1) ? '0 : cand_row + ROW_W'(1);
    for (int b = 0; b < BANK_NUM; b++) begin
      bank_row[b] = (32'(cand_bank) <= b) ? cand_row : cand_row_next;
      bank_due[b] = rec_due_r[b][bank_row[b]] && !(id_bus_en[b] && id_bus_row[b] == bank_row[b]);
      bank_rec[b] = '0;
      bank_rec[b].handle = rec_handle[b][bank_row[b]];
      bank_rec[b].length = rec_length[b][bank_row[b]];
      bank_rec[b].mac_err = rec_mac_err[b][bank_row[b]];
      bank_rec[b].oversize = rec_oversize[b][bank_row[b]] || !rec_complete[b][bank_row[b]];
      bank_rec[b].dispatched = rec_dispatched[b][bank_row[b]];
      bank_rec[b].lane = rec_lane[b][bank_row[b]];
      bank_rec[b].cause = rec_cause[b][bank_row[b]];
    end
    for (int n = 0; n < BANK_NUM; n++) due_at[n] = bank_due[cand_bank+BANK_W'(n)];
  end

  // candidates for every release count
  always_comb begin
    for (int n = 0; n <= SEG_NUM; n++) begin
      cand_step[n] = rec_add(cand_idx_r, 3'(n));
      for (int i = 0; i < SEG_NUM; i++) due_step[n][i] = due_at[n+i];
      used_step[n]    = used_r + REC_CNT_W'(i_alloc_num) - REC_CNT_W'(n);
      visible_step[n] = visible_r + REC_CNT_W'(i_commit_num) - REC_CNT_W'(n);
      seq_step[n]     = rel_seq_r + seq_t'(n);
    end
  end

  // release in sequence order
  always_comb begin
    logic run;
    run         = 1'b1;
    release_num = '0;
    for (int i = 0; i < SEG_NUM; i++) begin
      run            = run && visible_r > REC_CNT_W'(i) && cand_due_r[i];
      release_now[i] = run;
      if (run) release_num = release_num + 3'd1;
      release_rec[i]     = bank_rec[cand_bank+BANK_W'(i)];
      release_rec[i].seq = seq_step[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_idx_r  <= '0;
      cand_due_r  <= '0;
      used_r      <= '0;
      visible_r   <= '0;
      rel_seq_r   <= '0;
      o_rel_valid <= '0;
    end else begin
      cand_idx_r  <= cand_step[release_num];
      cand_due_r  <= due_step[release_num];
      used_r      <= used_step[release_num];
      visible_r   <= visible_step[release_num];
      rel_seq_r   <= seq_step[release_num];
      o_rel_valid <= release_now;
    end
  end

  always_ff @(posedge i_clk) begin
    o_rel_rec <= release_rec;
  end

  if (REC_DEPTH % BANK_NUM != 0) begin : g_size_check
    $error("record store depth %0d is not a multiple of %0d banks", REC_DEPTH, BANK_NUM);
  end

  // pragma translate_off
`ifndef SYNTHESIS
  a_store_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= REC_DEPTH);

  a_visible_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) visible_r <= used_r);

  seq_t check_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_seq_r <= '0;
    end else begin
      for (int i = 0; i < SEG_NUM; i++) begin
        if (o_rel_valid[i]) check_seq_r <= o_rel_rec[i].seq + seq_t'(1);
      end
    end
  end

  a_release_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rel_valid & (o_rel_valid + SEG_NUM'(1))) == '0);

  for (genvar i = 0; i < SEG_NUM; i++) begin : g_order_check
    a_release_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[i] |-> o_rel_rec[i].seq == check_seq_r + seq_t'(i));
  end

  for (genvar k = 0; k < LEN_PORT_NUM; k++) begin : g_len_check
    for (genvar m = k + 1; m < LEN_PORT_NUM; m++) begin : g_pair
      a_len_write_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_len_en[k] && i_len_en[m] && i_len_rec[k] == i_len_rec[m]));

      a_len_bank_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_len_en[k] && i_len_en[m]
          && i_len_rec[k][BANK_W-1:0] == i_len_rec[m][BANK_W-1:0]));
    end
  end

  for (genvar k = 0; k < SEG_NUM; k++) begin : g_id_check
    for (genvar m = k + 1; m < SEG_NUM; m++) begin : g_pair
      a_id_bank_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_id_en[k] && i_id_en[m] && i_id_rec[k][BANK_W-1:0] == i_id_rec[m][BANK_W-1:0]));
    end
  end
`endif
  // pragma translate_on

endmodule
