module gec_pss_cmp_sig
  import gec_pss_pkg::*;
#(
    localparam int BOUND_W = OFFSET_W + 1,
    localparam int SHIFT_W = POS_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // compare cycle
    input pss_sig_t                       i_sig,
    input logic     [VIEW_BYTES-1:0][7:0] i_view,
    input logic     [VIEW_BYTES-1:0]      i_fold_bit,
    input logic     [ SEG_IDX_W-1:0]      i_seg_idx,

    // mask cycle
    input  logic [SEG_BYTES-1:0] i_pos_valid,
    output logic [SEG_BYTES-1:0] o_hit,
    output logic                 o_match
);

  localparam int FOLD_BIT = 5;
  localparam int BOUND_SEG_W = BOUND_W - POS_IDX_W;
  localparam int REL_W = BOUND_SEG_W + 1;

  // signature bytes as compared
  logic        [ SIG_BYTES-1:0]      slot_used;
  logic        [ SIG_BYTES-1:0][7:0] value;
  logic        [ SIG_BYTES-1:0][7:0] care;
  logic        [ SIG_BYTES-1:0][7:0] need_one;
  logic        [ SIG_BYTES-1:0][7:0] need_zero;
  logic        [VIEW_BYTES-1:0][7:0] view;

  // byte compare
  logic        [ SEG_BYTES-1:0]      hit_nxt;
  logic        [ SEG_BYTES-1:0]      hit_r;

  // offset window
  logic        [   BOUND_W-1:0]      first_end;
  logic        [   BOUND_W-1:0]      last_end;
  logic signed [     REL_W-1:0]      first_rel;
  logic signed [     REL_W-1:0]      last_rel;
  logic        [   SHIFT_W-1:0]      low_shift_nxt;
  logic        [   SHIFT_W-1:0]      high_shift_nxt;
  logic        [   SHIFT_W-1:0]      low_shift_r;
  logic        [   SHIFT_W-1:0]      high_shift_r;
  logic        [ SEG_BYTES-1:0]      window;

  // used byte slots and case folding
  assign slot_used = {SIG_BYTES{1'b1}} << ~i_sig.len_m1;

  always_comb begin
    for (int slot = 0; slot < SIG_BYTES; slot++) begin
      value[slot] = i_sig.value[slot];
      if (i_sig.nocase && (i_sig.value[slot] >= "A") && (i_sig.value[slot] <= "Z")) begin
        value[slot][FOLD_BIT] = 1'b1;
      end
      care[slot] = i_sig.mask[slot] & {8{slot_used[slot]}};
    end
  end

  // compared bits that need a one or a zero
  always_comb begin
    for (int slot = 0; slot < SIG_BYTES; slot++) begin
      need_one[slot]  = care[slot] & value[slot];
      need_zero[slot] = care[slot] & ~value[slot];
    end
  end

  always_comb begin
    for (int index = 0; index < VIEW_BYTES; index++) begin
      view[index] = i_view[index];
      view[index][FOLD_BIT] = i_sig.nocase ? i_fold_bit[index] : i_view[index][FOLD_BIT];
    end
  end

  // byte compare at every end position
  for (genvar pos = 0; pos < SEG_BYTES; pos++) begin : g_pos
    logic [SIG_BYTES-1:0] byte_equal;

    always_comb begin
      for (int slot = 0; slot < SIG_BYTES; slot++) begin
        byte_equal[slot] =
            ((view[pos+slot] & need_zero[slot]) | (~view[pos+slot] & need_one[slot])) == 8'h00;
      end
    end

    assign hit_nxt[pos] = i_sig.enable && (&byte_equal);
  end

  always_ff @(posedge i_clk) begin
    hit_r <= hit_nxt;
  end

  // window bounds on the end offset
  // The start bound also keeps the occurrence inside the frame, because start
  // is never negative.
  assign first_end = BOUND_W'(i_sig.win_start) + BOUND_W'(i_sig.len_m1);
  assign last_end  = BOUND_W'(i_sig.win_end) + BOUND_W'(i_sig.len_m1);

  // bounds relative to the segment
  // The segment offset is a multiple of the segment size, so only the upper
  // bits of each bound take part in the subtraction.
  assign first_rel = REL_W'(first_end[BOUND_W-1:POS_IDX_W]) - REL_W'(i_seg_idx);
  assign last_rel  = REL_W'(last_end[BOUND_W-1:POS_IDX_W]) - REL_W'(i_seg_idx);

  always_comb begin
    if (first_rel < 0) begin
      low_shift_nxt = '0;
    end else if (first_rel == 0) begin
      low_shift_nxt = SHIFT_W'(first_end[POS_IDX_W-1:0]);
    end else begin
      low_shift_nxt = SHIFT_W'(SEG_BYTES);
    end

    if (last_rel < 0) begin
      high_shift_nxt = SHIFT_W'(SEG_BYTES);
    end else if (last_rel == 0) begin
      high_shift_nxt = {1'b0, ~last_end[POS_IDX_W-1:0]};
    end else begin
      high_shift_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    low_shift_r  <= low_shift_nxt;
    high_shift_r <= high_shift_nxt;
  end

  // window decode and mask
  assign window  = ({SEG_BYTES{1'b1}} << low_shift_r) & ({SEG_BYTES{1'b1}} >> high_shift_r);
  assign o_hit   = hit_r & window & i_pos_valid;
  assign o_match = |o_hit;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // direct window check at every position
  logic [SEG_BYTES-1:0] window_direct;

  always_comb begin
    for (int pos = 0; pos < SEG_BYTES; pos++) begin
      window_direct[pos] = (BOUND_W'({i_seg_idx, POS_IDX_W'(pos)}) >= first_end) &&
          (BOUND_W'({i_seg_idx, POS_IDX_W'(pos)}) <= last_end);
    end
  end

  a_window :
  assert property (window == $past(window_direct));

  a_disabled :
  assert property (!$past(i_sig.enable) |-> (o_hit == '0));
`endif
  // pragma translate_on

endmodule
