module gec_pss_cmp
  import gec_pss_pkg::*;
#(
    parameter int SIG_NUM = SIG_NUM_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input  pss_slot_t                                 i_slot,
    input  pss_sig_t  [BANK_NUM-1:0][SIG_NUM_MAX-1:0] i_sig,
    output pss_hit_t                                  o_hit
);

  localparam int FOLD_BIT = 5;

  // compare cycle
  logic     [ VIEW_BYTES-1:0]                  fold_bit;
  logic     [  SEG_BYTES-1:0]                  pos_valid_nxt;
  logic     [  SEG_BYTES-1:0]                  pos_valid_r;

  // mask cycle
  logic     [SIG_NUM_MAX-1:0][  SEG_BYTES-1:0] sig_hit;
  logic     [SIG_NUM_MAX-1:0]                  match_nxt;
  logic     [  SEG_BYTES-1:0][SIG_NUM_MAX-1:0] pos_hit;
  logic     [  SEG_BYTES-1:0]                  pos_any_nxt;
  logic     [  SEG_BYTES-1:0][  SIG_IDX_W-1:0] pos_sig_nxt;
  logic     [SIG_NUM_MAX-1:0]                  match_r;
  logic     [  SEG_BYTES-1:0]                  pos_any_r;
  logic     [  SEG_BYTES-1:0][  SIG_IDX_W-1:0] pos_sig_r;

  // first match cycle
  pss_hit_t                                    hit_nxt;
  pss_hit_t                                    hit_r;

  // case folding, once for all signatures
  always_comb begin
    for (int index = 0; index < VIEW_BYTES; index++) begin
      fold_bit[index] = i_slot.view[index][FOLD_BIT] ||
          ((i_slot.view[index] >= "A") && (i_slot.view[index] <= "Z"));
    end
  end

  // valid end positions
  assign pos_valid_nxt = i_slot.scan ? ~({SEG_BYTES{1'b1}} << i_slot.bytes) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_valid_r <= '0;
    end else begin
      pos_valid_r <= pos_valid_nxt;
    end
  end

  // signatures
  for (genvar sig = 0; sig < SIG_NUM_MAX; sig++) begin : g_sig
    if (sig < SIG_NUM) begin : g_built
      gec_pss_cmp_sig u_sig (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_sig      (i_sig[i_slot.bank][sig]),
          .i_view     (i_slot.view),
          .i_fold_bit (fold_bit),
          .i_seg_idx  (i_slot.seg_idx),
          .i_pos_valid(pos_valid_r),
          .o_hit      (sig_hit[sig]),
          .o_match    (match_nxt[sig])
      );
    end else begin : g_absent
      assign sig_hit[sig]   = '0;
      assign match_nxt[sig] = 1'b0;
    end
  end

  // lowest signature at each end position
  for (genvar pos = 0; pos < SEG_BYTES; pos++) begin : g_pos
    for (genvar sig = 0; sig < SIG_NUM_MAX; sig++) begin : g_sig
      assign pos_hit[pos][sig] = sig_hit[sig][pos];
    end

    assign {pos_any_nxt[pos], pos_sig_nxt[pos]} = lowest_sig(pos_hit[pos]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r   <= '0;
      pos_any_r <= '0;
    end else begin
      match_r   <= match_nxt;
      pos_any_r <= pos_any_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pos_sig_r <= pos_sig_nxt;
  end

  // first end position
  always_comb begin
    hit_nxt = first_hit(pos_any_r, pos_sig_r);
    hit_nxt.match = match_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  assign o_hit = hit_r;

  // Both searches are binary trees rather than priority chains, so that the
  // depth grows with the logarithm of the width.
  function automatic logic [SIG_IDX_W:0] lowest_sig(input logic [SIG_NUM_MAX-1:0] hit);
    logic [SIG_NUM_MAX-1:0]                found;
    logic [SIG_NUM_MAX-1:0][SIG_IDX_W-1:0] index;
    found = hit;
    index = '0;
    for (int level = 0; level < SIG_IDX_W; level++) begin
      for (int node = 0; node < (SIG_NUM_MAX >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | SIG_IDX_W'(1 << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  function automatic pss_hit_t first_hit(input logic [SEG_BYTES-1:0] any,
                                         input logic [SEG_BYTES-1:0][SIG_IDX_W-1:0] sig);
    logic     [SEG_BYTES-1:0]                found;
    logic     [SEG_BYTES-1:0][POS_IDX_W-1:0] pos;
    logic     [SEG_BYTES-1:0][SIG_IDX_W-1:0] first;
    pss_hit_t                                result;
    for (int leaf = 0; leaf < SEG_BYTES; leaf++) begin
      found[leaf] = any[leaf];
      pos[leaf]   = '0;
      first[leaf] = sig[leaf];
    end
    for (int level = 0; level < POS_IDX_W; level++) begin
      for (int node = 0; node < (SEG_BYTES >> (level + 1)); node++) begin
        pos[node]   = found[2*node] ? pos[2*node] : (pos[2*node+1] | POS_IDX_W'(1 << level));
        first[node] = found[2*node] ? first[2*node] : first[2*node+1];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    result           = '0;
    result.found     = found[0];
    result.first_pos = found[0] ? pos[0] : '0;
    result.first_sig = found[0] ? first[0] : '0;
    return result;
  endfunction

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (SIG_NUM < 1 || SIG_NUM > SIG_NUM_MAX) begin : g_param_check
    $error("gec_pss_cmp: SIG_NUM out of range");
  end

  a_found :
  assert property (o_hit.found == (o_hit.match != '0));

  a_first_sig :
  assert property (o_hit.found |-> o_hit.match[o_hit.first_sig]);

  a_not_found :
  assert property (!o_hit.found |-> (o_hit.first_pos == '0) && (o_hit.first_sig == '0));

  a_no_scan :
  assert property (!$past(i_slot.scan, CMP_LAT) |-> (o_hit == '0));

  if (SIG_NUM < SIG_NUM_MAX) begin : g_absent_assert
    a_absent :
    assert property (o_hit.match[SIG_NUM_MAX-1:SIG_NUM] == '0);
  end
`endif
  // pragma translate_on

endmodule
