module gec_prs_stage
  import gec_pkg::*;
#(
    parameter bit FINAL = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage input
    input lane_meta_t                            i_meta,
    input logic                                  i_active,
    input cap_t                                  i_cap_len,
    input logic                                  i_longer,
    input cap_t                                  i_cursor,
    input uc_idx_t                               i_idx,
    input logic       [   WIN_W-1:0]             i_window,
    input logic       [CONT_NUM-1:0][CONT_W-1:0] i_cont,
    input logic       [CONT_NUM-1:0]             i_cont_valid,

    // parser tables
    output uc_idx_t                o_uc_idx,
    input  ucode_t                 i_uc_word,
    output logic    [JT_KEY_W-1:0] o_jt_key,
    input  logic                   i_jt_hit,
    input  uc_idx_t                i_jt_next,

    // stage output
    output lane_meta_t                            o_meta,
    output logic                                  o_active,
    output cap_t                                  o_cap_len,
    output logic                                  o_longer,
    output cap_t                                  o_cursor,
    output uc_idx_t                               o_idx,
    output logic       [   WIN_W-1:0]             o_window,
    output logic       [CONT_NUM-1:0][CONT_W-1:0] o_cont,
    output logic       [CONT_NUM-1:0]             o_cont_valid
);

  // A field that starts at view byte 63 reaches three bytes further, so the
  // aligned view is kept three bytes wider than the 64-byte view.
  localparam int VIEW_EXT_BYTES = VIEW_BYTES + 3;
  localparam int VIEW_EXT_W = VIEW_EXT_BYTES * 8;
  localparam int POS_W = CAP_W + 1;
  localparam int PRODUCT_W = 12;

  typedef logic [CONT_NUM-1:0][CONT_W-1:0] cont_t;

  typedef struct packed {
    seq_t                       seq;
    layer_off_t [STAGE_MAX-1:0] layer_off;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    exc_t                       exc;
    cap_t                       cap_len;
    logic                       longer;
    cap_t                       cursor;
  } frame_t;

  frame_t                                   frame_in;

  logic                                     align_valid_r;
  logic                                     align_tok_r;
  logic                                     align_run_r;
  frame_t                                   align_frame_r;
  cont_t                                    align_cont_r;
  logic    [      CONT_NUM-1:0]             align_cont_valid_r;
  logic    [VIEW_EXT_BYTES-1:0][       7:0] align_view_r;
  ucode_t                                   align_word_r;
  logic    [         WIN_W-1:0]             shifted;
  logic                                     unused_shifted;
  logic                                     unused_word_valid;

  logic                                     extract_valid_r;
  logic                                     extract_tok_r;
  logic                                     extract_run_r;
  frame_t                                   extract_frame_r;
  cont_t                                    extract_cont_r;
  logic    [      CONT_NUM-1:0]             extract_cont_valid_r;
  logic    [     PRODUCT_W-1:0]             extract_product_r;
  logic    [         POS_W-1:0]             extract_cursor_bias_r;
  logic                                     extract_bias_zero_r;
  logic                                     extract_last_r;
  logic                                     extract_key_fault_r;
  logic                                     extract_field_fault_r;
  logic    [               7:0]             key_hi;
  logic    [               7:0]             key_lo;
  logic    [               7:0]             len_field;
  logic    [     PRODUCT_W-1:0]             product;
  logic    [         POS_W-1:0]             cursor_bias;
  logic                                     key_fault;
  logic    [     FIELD_NUM-1:0]             field_fit;
  logic    [     FIELD_NUM-1:0]             field_en;
  logic    [     FIELD_NUM-1:0][CONT_W-1:0] field_value;
  cont_t                                    cont_nxt;
  logic    [      CONT_NUM-1:0]             cont_valid_nxt;

  logic                                     result_valid_r;
  logic                                     result_tok_r;
  logic                                     result_active_r;
  frame_t                                   result_frame_r;
  uc_idx_t                                  result_idx_r;
  cont_t                                    result_cont_r;
  logic    [      CONT_NUM-1:0]             result_cont_valid_r;
  logic    [      CURSOR_W-1:0]             hdr_end;
  logic                                     zero_len;
  logic                                     end_fault;
  logic                                     active_nxt;
  frame_t                                   frame_nxt;

  assign frame_in = '{
          seq: i_meta.seq,
          layer_off: i_meta.layer_off,
          layer_cnt: i_meta.layer_cnt,
          exc: i_meta.exc,
          cap_len: i_cap_len,
          longer: i_longer,
          cursor: i_cursor
      };

  // cycle 1: align view, read microcode
  assign o_uc_idx = i_idx;

  always_comb begin
    shifted = i_window;
    for (int b = 0; b < CAP_W; b++) begin
      if (i_cursor[b]) begin
        shifted = shifted >> (8 << b);
      end
    end
  end

  assign unused_shifted = ^shifted[WIN_W-1:VIEW_EXT_W];

  // the valid bit is used in cycle 1 only
  assign unused_word_valid = align_word_r.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= 1'b0;
      align_tok_r   <= 1'b0;
      align_run_r   <= 1'b0;
    end else begin
      align_valid_r <= i_meta.valid;
      align_tok_r   <= i_meta.tok;
      align_run_r   <= i_active && i_uc_word.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    align_frame_r      <= frame_in;
    align_cont_r       <= i_cont;
    align_cont_valid_r <= i_cont_valid;
    align_view_r       <= shifted[VIEW_EXT_W-1:0];
    align_word_r       <= i_uc_word;
  end

  // cycle 2: key, length field and field writes
  always_comb begin
    key_hi = align_view_r[align_word_r.key_off_hi] & align_word_r.key_mask_hi;
    key_lo = align_view_r[align_word_r.key_off_lo] & align_word_r.key_mask_lo;
    len_field = (align_view_r[align_word_r.len_off] & align_word_r.len_mask) >>
        align_word_r.len_shift;
    product = PRODUCT_W'(len_field) * PRODUCT_W'(align_word_r.len_scale);
    cursor_bias = POS_W'(align_frame_r.cursor) + POS_W'(align_word_r.len_bias);
  end

  assign o_jt_key = {align_word_r.state, key_hi, key_lo};

  // used key and length bytes
  always_comb begin
    key_fault = 1'b0;
    if ((align_word_r.key_mask_hi != '0) &&
        (POS_W'(align_frame_r.cursor) + POS_W'(align_word_r.key_off_hi) >=
         POS_W'(align_frame_r.cap_len))) begin
      key_fault = 1'b1;
    end
    if ((align_word_r.key_mask_lo != '0) &&
        (POS_W'(align_frame_r.cursor) + POS_W'(align_word_r.key_off_lo) >=
         POS_W'(align_frame_r.cap_len))) begin
      key_fault = 1'b1;
    end
    if ((align_word_r.len_scale != '0) &&
        (POS_W'(align_frame_r.cursor) + POS_W'(align_word_r.len_off) >=
         POS_W'(align_frame_r.cap_len))) begin
      key_fault = 1'b1;
    end
  end

  // field values, right-aligned
  always_comb begin
    for (int f = 0; f < FIELD_NUM; f++) begin
      field_value[f] = {
        align_view_r[align_word_r.fields[f].off],
        align_view_r[7'(align_word_r.fields[f].off)+7'd1],
        align_view_r[7'(align_word_r.fields[f].off)+7'd2],
        align_view_r[7'(align_word_r.fields[f].off)+7'd3]
      } >> (8 * (3 - 32'(align_word_r.fields[f].size)));
      field_fit[f] = POS_W'(align_frame_r.cursor) + POS_W'(align_word_r.fields[f].off) +
          POS_W'(align_word_r.fields[f].size) < POS_W'(align_frame_r.cap_len);
      field_en[f] = align_word_r.fields[f].en;
    end
  end

  // container writes, higher field number last
  always_comb begin
    cont_nxt = align_cont_r;
    cont_valid_nxt = align_cont_valid_r;
    for (int f = 0; f < FIELD_NUM; f++) begin
      if (align_run_r && align_word_r.fields[f].en && field_fit[f]) begin
        cont_nxt[align_word_r.fields[f].cont] = field_value[f];
        cont_valid_nxt[align_word_r.fields[f].cont] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extract_valid_r <= 1'b0;
      extract_tok_r   <= 1'b0;
      extract_run_r   <= 1'b0;
    end else begin
      extract_valid_r <= align_valid_r;
      extract_tok_r   <= align_tok_r;
      extract_run_r   <= align_run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    extract_frame_r       <= align_frame_r;
    extract_cont_r        <= cont_nxt;
    extract_cont_valid_r  <= cont_valid_nxt;
    extract_product_r     <= product;
    extract_cursor_bias_r <= cursor_bias;
    extract_bias_zero_r   <= (align_word_r.len_bias == '0);
    extract_last_r        <= align_word_r.last;
    extract_key_fault_r   <= key_fault;
    extract_field_fault_r <= |(field_en & ~field_fit);
  end

  // cycle 3: header end, checks, next index
  assign hdr_end   = CURSOR_W'(extract_cursor_bias_r) + CURSOR_W'(extract_product_r);
  assign zero_len  = extract_bias_zero_r && (extract_product_r == '0);
  assign end_fault = (hdr_end > CURSOR_W'(extract_frame_r.cap_len)) || extract_field_fault_r;

  // A stage runs only after every stage before it ran, so the layer count
  // equals the stage number and selects the offset slot.
  always_comb begin
    frame_nxt  = extract_frame_r;
    active_nxt = 1'b0;
    if (extract_run_r) begin
      for (int k = 0; k < STAGE_MAX; k++) begin
        if (extract_frame_r.layer_cnt == LAYER_CNT_W'(k)) begin
          frame_nxt.layer_off[k] = extract_frame_r.cursor[LAYER_OFF_W-1:0];
        end
      end
      frame_nxt.layer_cnt = extract_frame_r.layer_cnt + 1'b1;
      if (extract_key_fault_r || (!zero_len && end_fault)) begin
        frame_nxt.exc.overrun = extract_frame_r.longer;
        frame_nxt.exc.trunc   = !extract_frame_r.longer;
      end else if (zero_len) begin
        frame_nxt.exc.zero_len = 1'b1;
      end else if (!extract_last_r && i_jt_hit) begin
        if (FINAL) begin
          frame_nxt.exc.layers = 1'b1;
        end else begin
          active_nxt = 1'b1;
          frame_nxt.cursor = hdr_end[CAP_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r  <= 1'b0;
      result_tok_r    <= 1'b0;
      result_active_r <= 1'b0;
    end else begin
      result_valid_r  <= extract_valid_r;
      result_tok_r    <= extract_tok_r;
      result_active_r <= active_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    result_frame_r      <= frame_nxt;
    result_idx_r        <= i_jt_next;
    result_cont_r       <= extract_cont_r;
    result_cont_valid_r <= extract_cont_valid_r;
  end

  assign o_meta = '{
          valid: result_valid_r,
          tok: result_tok_r,
          seq: result_frame_r.seq,
          layer_off: result_frame_r.layer_off,
          layer_cnt: result_frame_r.layer_cnt,
          exc: result_frame_r.exc
      };
  assign o_active = result_active_r;
  assign o_cap_len = result_frame_r.cap_len;
  assign o_longer = result_frame_r.longer;
  assign o_cursor = result_frame_r.cursor;
  assign o_idx = result_idx_r;
  assign o_cont = result_cont_r;
  assign o_cont_valid = result_cont_valid_r;

  // window to the next stage, not needed past the last one
  if (FINAL) begin : g_window_end
    assign o_window = '0;
  end else begin : g_window_carry
    logic [WIN_W-1:0] align_window_r;
    logic [WIN_W-1:0] extract_window_r;
    logic [WIN_W-1:0] result_window_r;

    always_ff @(posedge i_clk) begin
      align_window_r   <= i_window;
      extract_window_r <= align_window_r;
      result_window_r  <= extract_window_r;
    end

    assign o_window = result_window_r;
  end

`ifndef SYNTHESIS
  // stage invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_meta.valid && i_meta.tok))
  else $error("gec_prs_stage: stage input is both a frame and a token");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_active |-> i_meta.valid)
  else $error("gec_prs_stage: active stage input without a frame");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      extract_run_r |-> 32'(extract_frame_r.layer_cnt) < STAGE_MAX)
  else $error("gec_prs_stage: layer count past the offset slots");
`endif

endmodule
