module gec_prs
  import gec_pkg::*;
#(
    parameter int STAGE_NUM = STAGE_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane input
    input lane_in_t             i_in,
    input logic     [WIN_W-1:0] i_window,

    // parser tables
    output uc_idx_t [STAGE_NUM-1:0]               o_uc_idx,
    input  ucode_t  [STAGE_NUM-1:0]               i_uc_word,
    output logic    [STAGE_NUM-1:0][JT_KEY_W-1:0] o_jt_key,
    input  logic    [STAGE_NUM-1:0]               i_jt_hit,
    input  uc_idx_t [STAGE_NUM-1:0]               i_jt_next,
    input  uc_idx_t                               i_start_idx,

    // lane output
    output lane_meta_t                            o_meta,
    output logic       [CONT_NUM-1:0][CONT_W-1:0] o_cont,
    output logic       [CONT_NUM-1:0]             o_cont_valid
);

  // A field that starts at view byte 63 reaches three bytes further, so the
  // aligned view is kept three bytes wider than the 64-byte view.
  localparam int VIEW_EXT_BYTES = VIEW_BYTES + 3;
  localparam int VIEW_EXT_W = VIEW_EXT_BYTES * 8;
  localparam int POS_W = CAP_W + 1;
  localparam int PRODUCT_W = 12;
  localparam int PAD_NUM = PRS_LAT - 3 * STAGE_NUM;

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

  typedef struct packed {
    seq_t                       seq;
    layer_off_t [STAGE_MAX-1:0] layer_off;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    exc_t                       exc;
    cont_t                      cont;
    logic [CONT_NUM-1:0]        cont_valid;
  } result_t;

  // stage chain, entry s is the input of stage s
  logic    [STAGE_NUM:0]               chain_valid;
  logic    [STAGE_NUM:0]               chain_tok;
  logic    [STAGE_NUM:0]               chain_active;
  frame_t  [STAGE_NUM:0]               chain_frame;
  uc_idx_t [STAGE_NUM:0]               chain_idx;
  logic    [STAGE_NUM:0][   WIN_W-1:0] chain_window;
  cont_t   [STAGE_NUM:0]               chain_cont;
  logic    [STAGE_NUM:0][CONT_NUM-1:0] chain_cont_valid;

  result_t                             tail;
  logic                                unused_tail;

  // stage 0 input
  assign chain_valid[0] = i_in.valid;
  assign chain_tok[0] = i_in.tok;
  assign chain_active[0] = i_in.valid;
  assign chain_frame[0] = '{
          seq: i_in.seq,
          layer_off: '0,
          layer_cnt: '0,
          exc: '0,
          cap_len: i_in.cap_len,
          longer: i_in.longer,
          cursor: '0
      };
  assign chain_idx[0] = i_start_idx;
  assign chain_window[0] = i_window;
  assign chain_cont[0] = '0;
  assign chain_cont_valid[0] = '0;

  for (genvar s = 0; s < STAGE_NUM; s++) begin : g_stage
    localparam bit FINAL = (s == STAGE_NUM - 1);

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

    // cycle 1: align view, read microcode
    assign o_uc_idx[s] = chain_idx[s];

    always_comb begin
      shifted = chain_window[s];
      for (int b = 0; b < CAP_W; b++) begin
        if (chain_frame[s].cursor[b]) begin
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
        align_valid_r <= chain_valid[s];
        align_tok_r   <= chain_tok[s];
        align_run_r   <= chain_active[s] && i_uc_word[s].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      align_frame_r      <= chain_frame[s];
      align_cont_r       <= chain_cont[s];
      align_cont_valid_r <= chain_cont_valid[s];
      align_view_r       <= shifted[VIEW_EXT_W-1:0];
      align_word_r       <= i_uc_word[s];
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

    assign o_jt_key[s] = {align_word_r.state, key_hi, key_lo};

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
      extract_field_fault_r <= |(field_enable(align_word_r.fields) & ~field_fit);
    end

    // cycle 3: header end, checks, next index
    assign hdr_end   = CURSOR_W'(extract_cursor_bias_r) + CURSOR_W'(extract_product_r);
    assign zero_len  = extract_bias_zero_r && (extract_product_r == '0);
    assign end_fault = (hdr_end > CURSOR_W'(extract_frame_r.cap_len)) || extract_field_fault_r;

    always_comb begin
      frame_nxt  = extract_frame_r;
      active_nxt = 1'b0;
      if (extract_run_r) begin
        frame_nxt.layer_off[s] = extract_frame_r.cursor[LAYER_OFF_W-1:0];
        frame_nxt.layer_cnt = extract_frame_r.layer_cnt + 1'b1;
        if (extract_key_fault_r || (!zero_len && end_fault)) begin
          frame_nxt.exc.overrun = extract_frame_r.longer;
          frame_nxt.exc.trunc   = !extract_frame_r.longer;
        end else if (zero_len) begin
          frame_nxt.exc.zero_len = 1'b1;
        end else if (!extract_last_r && i_jt_hit[s]) begin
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
      result_idx_r        <= i_jt_next[s];
      result_cont_r       <= extract_cont_r;
      result_cont_valid_r <= extract_cont_valid_r;
    end

    assign chain_valid[s+1]      = result_valid_r;
    assign chain_tok[s+1]        = result_tok_r;
    assign chain_active[s+1]     = result_active_r;
    assign chain_frame[s+1]      = result_frame_r;
    assign chain_idx[s+1]        = result_idx_r;
    assign chain_cont[s+1]       = result_cont_r;
    assign chain_cont_valid[s+1] = result_cont_valid_r;

    // window to the next stage, not needed past the last one
    if (FINAL) begin : g_window_end
      assign chain_window[s+1] = '0;
    end else begin : g_window_carry
      logic [WIN_W-1:0] align_window_r;
      logic [WIN_W-1:0] extract_window_r;
      logic [WIN_W-1:0] result_window_r;

      always_ff @(posedge i_clk) begin
        align_window_r   <= chain_window[s];
        extract_window_r <= align_window_r;
        result_window_r  <= extract_window_r;
      end

      assign chain_window[s+1] = result_window_r;
    end
  end

  assign tail = '{
          seq: chain_frame[STAGE_NUM].seq,
          layer_off: chain_frame[STAGE_NUM].layer_off,
          layer_cnt: chain_frame[STAGE_NUM].layer_cnt,
          exc: chain_frame[STAGE_NUM].exc,
          cont: chain_cont[STAGE_NUM],
          cont_valid: chain_cont_valid[STAGE_NUM]
      };

  assign unused_tail = ^{
          chain_active[STAGE_NUM],
          chain_idx[STAGE_NUM],
          chain_window[STAGE_NUM],
          chain_frame[STAGE_NUM].cap_len,
          chain_frame[STAGE_NUM].longer,
          chain_frame[STAGE_NUM].cursor
      };

  // delay for a reduced stage count
  if (PAD_NUM > 0) begin : g_pad
    logic    [PAD_NUM-1:0] pad_valid_r;
    logic    [PAD_NUM-1:0] pad_tok_r;
    result_t [PAD_NUM-1:0] pad_result_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pad_valid_r <= '0;
        pad_tok_r   <= '0;
      end else begin
        pad_valid_r[0] <= chain_valid[STAGE_NUM];
        pad_tok_r[0]   <= chain_tok[STAGE_NUM];
        for (int i = 1; i < PAD_NUM; i++) begin
          pad_valid_r[i] <= pad_valid_r[i-1];
          pad_tok_r[i]   <= pad_tok_r[i-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      pad_result_r[0] <= tail;
      for (int i = 1; i < PAD_NUM; i++) begin
        pad_result_r[i] <= pad_result_r[i-1];
      end
    end

    assign o_meta = '{
            valid: pad_valid_r[PAD_NUM-1],
            tok: pad_tok_r[PAD_NUM-1],
            seq: pad_result_r[PAD_NUM-1].seq,
            layer_off: pad_result_r[PAD_NUM-1].layer_off,
            layer_cnt: pad_result_r[PAD_NUM-1].layer_cnt,
            exc: pad_result_r[PAD_NUM-1].exc
        };
    assign o_cont = pad_result_r[PAD_NUM-1].cont;
    assign o_cont_valid = pad_result_r[PAD_NUM-1].cont_valid;
  end else begin : g_no_pad
    assign o_meta = '{
            valid: chain_valid[STAGE_NUM],
            tok: chain_tok[STAGE_NUM],
            seq: tail.seq,
            layer_off: tail.layer_off,
            layer_cnt: tail.layer_cnt,
            exc: tail.exc
        };
    assign o_cont = tail.cont;
    assign o_cont_valid = tail.cont_valid;
  end

  function automatic logic [FIELD_NUM-1:0] field_enable(input field_t [FIELD_NUM-1:0] fields);
    for (int f = 0; f < FIELD_NUM; f++) begin
      field_enable[f] = fields[f].en;
    end
  endfunction

  function automatic logic offsets_clear(input layer_off_t [STAGE_MAX-1:0] layer_off,
                                         input logic [LAYER_CNT_W-1:0] layer_cnt);
    offsets_clear = 1'b1;
    for (int k = 0; k < STAGE_MAX; k++) begin
      if ((k >= 32'(layer_cnt)) && (layer_off[k] != '0)) begin
        offsets_clear = 1'b0;
      end
    end
  endfunction

`ifndef SYNTHESIS
  // lane invariants
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_in.valid && i_in.tok))
  else $error("gec_prs: lane input is both a frame and a token");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_meta.valid |-> $onehot0(o_meta.exc))
  else $error("gec_prs: more than one exception");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta.valid |-> 32'(o_meta.layer_cnt) <= STAGE_NUM)
  else $error("gec_prs: layer count past the stage count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta.valid && o_meta.exc.layers |-> 32'(o_meta.layer_cnt) == STAGE_NUM)
  else $error("gec_prs: too many layers before the last stage");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meta.valid || o_meta.tok |-> offsets_clear(
      o_meta.layer_off, o_meta.layer_cnt
  ))
  else $error("gec_prs: offset set past the layer count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_meta.valid && o_meta.tok))
  else $error("gec_prs: output is both a frame and a token");
`endif

endmodule
