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

  localparam int PAD_NUM = PRS_LAT - 3 * STAGE_NUM;

  typedef logic [CONT_NUM-1:0][CONT_W-1:0] cont_t;

  typedef struct packed {
    seq_t                       seq;
    layer_off_t [STAGE_MAX-1:0] layer_off;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    exc_t                       exc;
    cont_t                      cont;
    logic [CONT_NUM-1:0]        cont_valid;
  } result_t;

  // stage chain, entry s is the input of stage s
  lane_meta_t [STAGE_NUM:0]               chain_meta;
  logic       [STAGE_NUM:0]               chain_active;
  cap_t       [STAGE_NUM:0]               chain_cap_len;
  logic       [STAGE_NUM:0]               chain_longer;
  cap_t       [STAGE_NUM:0]               chain_cursor;
  uc_idx_t    [STAGE_NUM:0]               chain_idx;
  logic       [STAGE_NUM:0][   WIN_W-1:0] chain_window;
  cont_t      [STAGE_NUM:0]               chain_cont;
  logic       [STAGE_NUM:0][CONT_NUM-1:0] chain_cont_valid;

  result_t                                tail;
  logic                                   unused_tail;

  // stage 0 input
  assign chain_meta[0] = '{
          valid: i_in.valid,
          tok: i_in.tok,
          seq: i_in.seq,
          layer_off: '0,
          layer_cnt: '0,
          exc: '0
      };
  assign chain_active[0] = i_in.valid;
  assign chain_cap_len[0] = i_in.cap_len;
  assign chain_longer[0] = i_in.longer;
  assign chain_cursor[0] = '0;
  assign chain_idx[0] = i_start_idx;
  assign chain_window[0] = i_window;
  assign chain_cont[0] = '0;
  assign chain_cont_valid[0] = '0;

  for (genvar s = 0; s < STAGE_NUM; s++) begin : g_stage
    gec_prs_stage #(
        .FINAL(s == STAGE_NUM - 1)
    ) u_stage (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_meta      (chain_meta[s]),
        .i_active    (chain_active[s]),
        .i_cap_len   (chain_cap_len[s]),
        .i_longer    (chain_longer[s]),
        .i_cursor    (chain_cursor[s]),
        .i_idx       (chain_idx[s]),
        .i_window    (chain_window[s]),
        .i_cont      (chain_cont[s]),
        .i_cont_valid(chain_cont_valid[s]),
        .o_uc_idx    (o_uc_idx[s]),
        .i_uc_word   (i_uc_word[s]),
        .o_jt_key    (o_jt_key[s]),
        .i_jt_hit    (i_jt_hit[s]),
        .i_jt_next   (i_jt_next[s]),
        .o_meta      (chain_meta[s+1]),
        .o_active    (chain_active[s+1]),
        .o_cap_len   (chain_cap_len[s+1]),
        .o_longer    (chain_longer[s+1]),
        .o_cursor    (chain_cursor[s+1]),
        .o_idx       (chain_idx[s+1]),
        .o_window    (chain_window[s+1]),
        .o_cont      (chain_cont[s+1]),
        .o_cont_valid(chain_cont_valid[s+1])
    );
  end

  assign tail = '{
          seq: chain_meta[STAGE_NUM].seq,
          layer_off: chain_meta[STAGE_NUM].layer_off,
          layer_cnt: chain_meta[STAGE_NUM].layer_cnt,
          exc: chain_meta[STAGE_NUM].exc,
          cont: chain_cont[STAGE_NUM],
          cont_valid: chain_cont_valid[STAGE_NUM]
      };

  assign unused_tail = ^{
          chain_active[STAGE_NUM],
          chain_idx[STAGE_NUM],
          chain_window[STAGE_NUM],
          chain_cap_len[STAGE_NUM],
          chain_longer[STAGE_NUM],
          chain_cursor[STAGE_NUM]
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
        pad_valid_r[0] <= chain_meta[STAGE_NUM].valid;
        pad_tok_r[0]   <= chain_meta[STAGE_NUM].tok;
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
            valid: chain_meta[STAGE_NUM].valid,
            tok: chain_meta[STAGE_NUM].tok,
            seq: tail.seq,
            layer_off: tail.layer_off,
            layer_cnt: tail.layer_cnt,
            exc: tail.exc
        };
    assign o_cont = tail.cont;
    assign o_cont_valid = tail.cont_valid;
  end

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

  for (genvar s = 0; s < STAGE_NUM; s++) begin : g_stage_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_active[s] |-> 32'(chain_meta[s].layer_cnt) == s)
    else $error("gec_prs: active frame at stage %0d with another layer count", s);
  end
`endif

endmodule
