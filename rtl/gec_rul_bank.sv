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

  // rule storage
  logic [ENTRY_NUM-1:0][ CRIT_MAX-1:0]                   value_r;
  logic [ENTRY_NUM-1:0][ CRIT_MAX-1:0]                   mask_r;
  logic [ENTRY_NUM-1:0]                                  valid_r;

  // indexed read
  logic [ENTRY_MAX-1:0]                                  valid_all;
  logic [ENTRY_MAX-1:0][ CRIT_MAX-1:0]                   mask_all;
  logic [ENTRY_MAX-1:0][ CRIT_MAX-1:0]                   value_all;

  // segment compare
  logic [ LANE_NUM-1:0][ENTRY_MAX-1:0][RULE_SEG_NUM-1:0] seg_hit_nxt;
  logic [ LANE_NUM-1:0][ENTRY_MAX-1:0][RULE_SEG_NUM-1:0] seg_hit_r;

  // table write, whole rule at once
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRY_NUM; entry++) begin
      if (i_write && (i_entry == ENTRY_IDX_W'(entry))) begin
        value_r[entry] <= i_wdata.value;
        mask_r[entry]  <= i_wdata.mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int entry = 0; entry < ENTRY_NUM; entry++) begin
        if (i_write && (i_entry == ENTRY_IDX_W'(entry))) begin
          valid_r[entry] <= i_wdata.valid;
        end
      end
    end
  end

  // table read
  assign valid_all = ENTRY_MAX'(valid_r);
  assign mask_all = (ENTRY_MAX * CRIT_MAX)'(mask_r);
  assign value_all = (ENTRY_MAX * CRIT_MAX)'(value_r);
  assign o_rdata = valid_all[i_entry] ?
      '{valid: 1'b1, mask: mask_all[i_entry], value: value_all[i_entry]}
      : '0;

  // segment compare
  // The rule valid bit is folded into segment 0, so that it is read in the
  // compare cycle together with the value and mask.
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_cmp_lane
    for (genvar entry = 0; entry < ENTRY_MAX; entry++) begin : g_cmp_entry
      if (entry < ENTRY_NUM) begin : g_built
        logic [RULE_SEG_NUM-1:0] seg_equal;

        for (genvar seg = 0; seg < RULE_SEG_NUM; seg++) begin : g_seg
          assign seg_equal[seg] = ((i_crit[lane][seg*RULE_SEG_W+:RULE_SEG_W] ^
                                    value_r[entry][seg*RULE_SEG_W+:RULE_SEG_W]) &
                                   mask_r[entry][seg*RULE_SEG_W+:RULE_SEG_W]) == '0;
        end

        assign seg_hit_nxt[lane][entry] = seg_equal & {{(RULE_SEG_NUM - 1) {1'b1}}, valid_r[entry]};
      end else begin : g_absent
        assign seg_hit_nxt[lane][entry] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    seg_hit_r <= seg_hit_nxt;
  end

  assign o_seg_hit = seg_hit_r;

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
