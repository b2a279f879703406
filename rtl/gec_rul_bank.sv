module gec_rul_bank
  import gec_pkg::*;
#(
    parameter  int ENTRY_MAX   = 16,
    parameter  int ENTRY_NUM   = ENTRY_MAX,
    localparam int ENTRY_IDX_W = $clog2(ENTRY_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // table access
    input  logic                    i_write,
    input  logic  [ENTRY_IDX_W-1:0] i_entry,
    input  rule_t                   i_wdata,
    output rule_t                   o_rdata,

    // compare ports
    input  logic [LANE_NUM-1:0][ CRIT_MAX-1:0]                   i_crit,
    output logic [LANE_NUM-1:0][ENTRY_MAX-1:0][RULE_SEG_NUM-1:0] o_seg_hit
);

  // rule storage, whole rule written at once
  logic [ENTRY_NUM-1:0]                                  valid;
  logic [ENTRY_NUM-1:0][ CRIT_MAX-1:0]                   value;
  logic [ENTRY_NUM-1:0][ CRIT_MAX-1:0]                   mask;

  // segment compare, built entries only
  logic [ LANE_NUM-1:0][ENTRY_NUM-1:0][RULE_SEG_NUM-1:0] seg_hit_nxt;
  logic [ LANE_NUM-1:0][ENTRY_NUM-1:0][RULE_SEG_NUM-1:0] seg_hit_r;

  gec_tcam_store #(
      .ENTRY_MAX(ENTRY_MAX),
      .ENTRY_NUM(ENTRY_NUM),
      .WIDTH    (CRIT_MAX)
  ) u_store (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_write (i_write),
      .i_entry (i_entry),
      .i_wvalid(i_wdata.valid),
      .i_wvalue(i_wdata.value),
      .i_wmask (i_wdata.mask),
      .o_rvalid(o_rdata.valid),
      .o_rvalue(o_rdata.value),
      .o_rmask (o_rdata.mask),
      .o_valid (valid),
      .o_value (value),
      .o_mask  (mask)
  );

  // segment compare
  // The rule valid bit is folded into segment 0, so that it is read in the
  // compare cycle together with the value and mask.
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_cmp_lane
    for (genvar entry = 0; entry < ENTRY_NUM; entry++) begin : g_cmp_entry
      logic [RULE_SEG_NUM-1:0] seg_equal;

      for (genvar seg = 0; seg < RULE_SEG_NUM; seg++) begin : g_seg
        assign seg_equal[seg] = ((i_crit[lane][seg*RULE_SEG_W+:RULE_SEG_W] ^
                                  value[entry][seg*RULE_SEG_W+:RULE_SEG_W]) &
                                 mask[entry][seg*RULE_SEG_W+:RULE_SEG_W]) == '0;
      end

      assign seg_hit_nxt[lane][entry] = seg_equal & {{(RULE_SEG_NUM - 1) {1'b1}}, valid[entry]};
    end
  end

  always_ff @(posedge i_clk) begin
    seg_hit_r <= seg_hit_nxt;
  end

  // unbuilt entries of a reduced build have no register and read zero
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      o_seg_hit[lane] = (ENTRY_MAX * RULE_SEG_NUM)'(seg_hit_r[lane]);
    end
  end

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (ENTRY_NUM < 1 || ENTRY_NUM > ENTRY_MAX) begin : g_param_check
    $error("gec_rul_bank: ENTRY_NUM out of range");
  end

  if (ENTRY_NUM < ENTRY_MAX) begin : g_absent_assert
    for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
      a_seg_built :
      assert property (o_seg_hit[lane][ENTRY_MAX-1:ENTRY_NUM] == '0);
    end
  end
`endif
  // pragma translate_on

endmodule
