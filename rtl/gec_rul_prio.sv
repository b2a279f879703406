module gec_rul_prio #(
    parameter  int OUT_NUM = 16,
    parameter  int IDX_W   = 2,
    localparam int RADIX   = 4,
    localparam int SEL_W   = $clog2(RADIX)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic [RADIX*OUT_NUM-1:0]                  i_hit,
    input  logic [RADIX*OUT_NUM-1:0][      IDX_W-1:0] i_idx,
    output logic [      OUT_NUM-1:0]                  o_hit,
    output logic [      OUT_NUM-1:0][IDX_W+SEL_W-1:0] o_idx
);

  logic [OUT_NUM-1:0]                  hit_nxt;
  logic [OUT_NUM-1:0][IDX_W+SEL_W-1:0] idx_nxt;
  logic [OUT_NUM-1:0]                  hit_r;
  logic [OUT_NUM-1:0][IDX_W+SEL_W-1:0] idx_r;

  // lowest hit of each group of four
  always_comb begin
    for (int group = 0; group < OUT_NUM; group++) begin
      hit_nxt[group] = |i_hit[group*RADIX+:RADIX];
      idx_nxt[group] = '0;
      for (int sel = RADIX - 1; sel >= 0; sel--) begin
        if (i_hit[group*RADIX+sel]) begin
          idx_nxt[group] = {SEL_W'(sel), i_idx[group*RADIX+sel]};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    idx_r <= idx_nxt;
  end

  assign o_hit = hit_r;
  assign o_idx = idx_r;

endmodule
