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

  // record storage
  handle_t [   REC_DEPTH-1:0]                               rec_handle;
  len_t    [   REC_DEPTH-1:0]                               rec_length;
  logic    [   REC_DEPTH-1:0]                               rec_mac_err;
  logic    [   REC_DEPTH-1:0]                               rec_oversize;
  logic    [   REC_DEPTH-1:0]                               rec_complete;
  logic    [   REC_DEPTH-1:0]                               rec_tvalid_r;
  time_t   [   REC_DEPTH-1:0]                               rec_time;
  logic    [   REC_DEPTH-1:0]                               rec_dispatched;
  logic    [   REC_DEPTH-1:0]                               rec_lane;
  cause_e  [   REC_DEPTH-1:0]                               rec_cause;

  logic    [LEN_PORT_NUM-1:0]                               len_over;
  len_t    [LEN_PORT_NUM-1:0]                               len_limited;

  // release state
  logic    [   REC_CNT_W-1:0]                               used_r;
  logic    [   REC_CNT_W-1:0]                               visible_r;
  seq_t                                                     rel_seq_r;

  logic    [   REC_DEPTH-1:0]                               rec_due_r;
  logic    [   REC_DEPTH-1:0]                               rec_new;
  time_t   [   REC_DEPTH-1:0]                               rec_age_ahead;
  logic    [       SEG_NUM:0][  SEG_NUM-1:0][REC_IDX_W-1:0] cand_step;
  logic    [     SEG_NUM-1:0][REC_IDX_W-1:0]                cand_idx_r;
  logic    [       SEG_NUM:0][  SEG_NUM-1:0]                due_step;
  logic    [     SEG_NUM-1:0]                               cand_due_r;
  logic    [       SEG_NUM:0][REC_CNT_W-1:0]                used_step;
  logic    [       SEG_NUM:0][REC_CNT_W-1:0]                visible_step;
  seq_t    [       SEG_NUM:0]                               seq_step;
  logic    [     SEG_NUM-1:0]                               release_now;
  logic    [             2:0]                               release_num;
  rec_t    [     SEG_NUM-1:0]                               release_rec;

  function automatic logic [REC_IDX_W-1:0] rec_add(input logic [REC_IDX_W-1:0] idx,
                                                   input logic [2:0] inc);
    logic [REC_IDX_W:0] sum;
    sum = {1'b0, idx} + (REC_IDX_W + 1)'(inc);
    if (32'(sum) >= REC_DEPTH) sum = sum - (REC_IDX_W + 1)'(REC_DEPTH);
    return sum[REC_IDX_W-1:0];
  endfunction

  // length limit
  always_comb begin
    for (int p = 0; p < LEN_PORT_NUM; p++) begin
      len_over[p]    = 32'(i_len_length[p]) > MAX_FRAME_LEN;
      len_limited[p] = len_over[p] ? len_t'(MAX_FRAME_LEN) : i_len_length[p][LEN_W-1:0];
    end
  end

  // record writes
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REC_DEPTH; r++) begin
      for (int k = 0; k < SEG_NUM; k++) begin
        if (i_id_en[k] && 32'(i_id_rec[k]) == r) begin
          rec_handle[r]     <= i_id_handle[k];
          rec_cause[r]      <= i_id_cause[k];
          rec_dispatched[r] <= 1'b0;
          rec_lane[r]       <= 1'b0;
        end
      end
      for (int p = 0; p < LEN_PORT_NUM; p++) begin
        if (i_len_en[p] && 32'(i_len_rec[p]) == r) begin
          rec_length[r]   <= len_limited[p];
          rec_mac_err[r]  <= i_len_mac_err[p];
          rec_oversize[r] <= len_over[p];
          rec_complete[r] <= i_len_complete[p];
          rec_time[r]     <= i_len_time[p];
        end
      end
      for (int j = 0; j < LANE_NUM; j++) begin
        if (i_disp_en[j] && 32'(i_disp_rec[j]) == r) begin
          if (i_disp_aged[j]) begin
            rec_cause[r] <= CAUSE_AGE;
          end else begin
            rec_dispatched[r] <= 1'b1;
            rec_lane[r]       <= i_disp_lane[j];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_tvalid_r <= '0;
    end else begin
      for (int r = 0; r < REC_DEPTH; r++) begin
        for (int p = 0; p < LEN_PORT_NUM; p++) begin
          if (i_len_en[p] && 32'(i_len_rec[p]) == r) rec_tvalid_r[r] <= i_len_tvalid[p];
        end
      end
    end
  end

  // due flags are formed two cycles ahead and picked for the next cycle's candidates, to keep
  // the wide select off the release path. a sop write starts a new frame in its slot, far from
  // due, while later writes never change a valid time, so only sop writes mask the flags
  always_comb begin
    for (int r = 0; r < REC_DEPTH; r++) begin
      rec_age_ahead[r] = i_now + time_t'(2) - rec_time[r];
      rec_new[r] = 1'b0;
      for (int k = 0; k < SEG_NUM; k++) rec_new[r] |= i_id_en[k] && 32'(i_id_rec[k]) == r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_due_r <= '0;
    end else begin
      for (int r = 0; r < REC_DEPTH; r++) begin
        rec_due_r[r] <= rec_tvalid_r[r] && !rec_new[r] && 32'(rec_age_ahead[r]) >= DUE_AGE;
      end
    end
  end

  // candidates for every release count
  always_comb begin
    logic [REC_DEPTH-1:0] due_kept;
    due_kept = rec_due_r & ~rec_new;
    for (int n = 0; n <= SEG_NUM; n++) begin
      for (int i = 0; i < SEG_NUM; i++) begin
        cand_step[n][i] = rec_add(cand_idx_r[i], 3'(n));
        due_step[n][i]  = due_kept[cand_step[n][i]];
      end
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
      release_rec[i].seq        = seq_step[i];
      release_rec[i].handle     = rec_handle[cand_idx_r[i]];
      release_rec[i].length     = rec_length[cand_idx_r[i]];
      release_rec[i].mac_err    = rec_mac_err[cand_idx_r[i]];
      release_rec[i].oversize   = rec_oversize[cand_idx_r[i]] || !rec_complete[cand_idx_r[i]];
      release_rec[i].dispatched = rec_dispatched[cand_idx_r[i]];
      release_rec[i].lane       = rec_lane[cand_idx_r[i]];
      release_rec[i].cause      = rec_cause[cand_idx_r[i]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SEG_NUM; i++) cand_idx_r[i] <= REC_IDX_W'(i);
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
    end
  end
`endif
  // pragma translate_on

endmodule
