module gec_rul
  import gec_pkg::*;
#(
    parameter int RULE_NUM = RULE_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane input
    input lane_meta_t [LANE_NUM-1:0]               i_meta,
    input logic       [LANE_NUM-1:0][CRIT_MAX-1:0] i_crit,

    // lane output
    output lane_meta_t [LANE_NUM-1:0] o_meta,
    output logic       [LANE_NUM-1:0] o_rule_hit,
    output rule_idx_t  [LANE_NUM-1:0] o_rule,

    // table commands
    input  cmd_t                  i_cmd,
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    output logic                  o_cmd_done,
    output logic [    RULE_W-1:0] o_cmd_rdata
);

  // priority tree, four levels of four
  localparam int RADIX = 4;
  localparam int SEL_W = $clog2(RADIX);
  localparam int GROUP1_NUM = RULE_MAX / RADIX;
  localparam int GROUP2_NUM = GROUP1_NUM / RADIX;
  localparam int GROUP3_NUM = GROUP2_NUM / RADIX;
  localparam int GROUP4_NUM = GROUP3_NUM / RADIX;
  localparam int STAGE_NUM = RUL_LAT;

  // rule storage
  logic       [ RULE_NUM-1:0][  CRIT_MAX-1:0]                   value_r;
  logic       [ RULE_NUM-1:0][  CRIT_MAX-1:0]                   mask_r;
  logic       [ RULE_NUM-1:0]                                   valid_r;

  // command decode
  logic                                                         cmd_hit;
  logic                                                         cmd_write;
  rule_t                                                        cmd_wdata;
  rule_idx_t                                                    read_addr;
  logic       [ RULE_MAX-1:0]                                   valid_all;
  logic       [ RULE_MAX-1:0][  CRIT_MAX-1:0]                   mask_all;
  logic       [ RULE_MAX-1:0][  CRIT_MAX-1:0]                   value_all;
  rule_t                                                        read_entry;
  logic                                                         done_r;
  rule_t                                                        rdata_r;
  logic                                                         unused_cmd;

  // lane pipeline
  lane_meta_t [STAGE_NUM-1:0][  LANE_NUM-1:0]                   meta_r;
  logic       [ LANE_NUM-1:0][  RULE_MAX-1:0][RULE_SEG_NUM-1:0] seg_hit_nxt;
  logic       [ LANE_NUM-1:0][  RULE_MAX-1:0][RULE_SEG_NUM-1:0] seg_hit_r;
  logic       [ LANE_NUM-1:0][  RULE_MAX-1:0]                   rule_match;
  logic       [ LANE_NUM-1:0][GROUP1_NUM-1:0]                   hit1_nxt;
  logic       [ LANE_NUM-1:0][GROUP1_NUM-1:0][       SEL_W-1:0] idx1_nxt;
  logic       [ LANE_NUM-1:0][GROUP1_NUM-1:0]                   hit1_r;
  logic       [ LANE_NUM-1:0][GROUP1_NUM-1:0][       SEL_W-1:0] idx1_r;
  logic       [ LANE_NUM-1:0][GROUP2_NUM-1:0]                   hit2;
  logic       [ LANE_NUM-1:0][GROUP2_NUM-1:0][     2*SEL_W-1:0] idx2;
  logic       [ LANE_NUM-1:0][GROUP3_NUM-1:0]                   hit3;
  logic       [ LANE_NUM-1:0][GROUP3_NUM-1:0][     3*SEL_W-1:0] idx3;
  logic       [ LANE_NUM-1:0][GROUP4_NUM-1:0]                   hit4;
  logic       [ LANE_NUM-1:0][GROUP4_NUM-1:0][     4*SEL_W-1:0] idx4;

  // token at the compare cycle
  assign cmd_hit = i_meta[0].tok && (i_cmd.table_id == TBL_RULE);
  assign cmd_write = cmd_hit && (i_cmd.op == OP_WRITE);
  assign cmd_wdata = i_cmd_data[RULE_W-1:0];
  assign unused_cmd = ^{i_cmd_data[CMD_DATA_W-1:RULE_W], i_cmd.addr[TBL_ADDR_W-1:RULE_IDX_W]};

  // table write, whole rule at once
  always_ff @(posedge i_clk) begin
    for (int rule = 0; rule < RULE_NUM; rule++) begin
      if (cmd_write && (i_cmd.addr[RULE_IDX_W-1:0] == RULE_IDX_W'(rule))) begin
        value_r[rule] <= cmd_wdata.value;
        mask_r[rule]  <= cmd_wdata.mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int rule = 0; rule < RULE_NUM; rule++) begin
        if (cmd_write && (i_cmd.addr[RULE_IDX_W-1:0] == RULE_IDX_W'(rule))) begin
          valid_r[rule] <= cmd_wdata.valid;
        end
      end
    end
  end

  // table read
  // The entry is indexed rather than found by a compare loop, which synthesis
  // keeps as a priority chain as long as the rule count.
  assign read_addr = i_cmd.addr[RULE_IDX_W-1:0];
  assign valid_all = RULE_MAX'(valid_r);
  assign mask_all = (RULE_MAX * CRIT_MAX)'(mask_r);
  assign value_all = (RULE_MAX * CRIT_MAX)'(value_r);
  assign read_entry = valid_all[read_addr] ?
      '{valid: 1'b1, mask: mask_all[read_addr], value: value_all[read_addr]}
      : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= cmd_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_hit) begin
      rdata_r <= read_entry;
    end
  end

  // segment compare
  // The rule valid bit is folded into segment 0, so that it is read in the
  // compare cycle together with the value and mask.
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_cmp_lane
    for (genvar rule = 0; rule < RULE_MAX; rule++) begin : g_cmp_rule
      if (rule < RULE_NUM) begin : g_built
        logic [RULE_SEG_NUM-1:0] seg_equal;

        for (genvar seg = 0; seg < RULE_SEG_NUM; seg++) begin : g_seg
          assign seg_equal[seg] = ((i_crit[lane][seg*RULE_SEG_W+:RULE_SEG_W] ^
                                    value_r[rule][seg*RULE_SEG_W+:RULE_SEG_W]) &
                                   mask_r[rule][seg*RULE_SEG_W+:RULE_SEG_W]) == '0;
        end

        assign seg_hit_nxt[lane][rule] = seg_equal & {{(RULE_SEG_NUM - 1) {1'b1}}, valid_r[rule]};
      end else begin : g_absent
        assign seg_hit_nxt[lane][rule] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    seg_hit_r <= seg_hit_nxt;
  end

  // and stage and first priority level
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      for (int rule = 0; rule < RULE_MAX; rule++) begin
        rule_match[lane][rule] = (&seg_hit_r[lane][rule]) && meta_r[0][lane].valid;
      end
      for (int group = 0; group < GROUP1_NUM; group++) begin
        hit1_nxt[lane][group] = |rule_match[lane][group*RADIX+:RADIX];
        idx1_nxt[lane][group] = '0;
        for (int sel = RADIX - 1; sel >= 0; sel--) begin
          if (rule_match[lane][group*RADIX+sel]) begin
            idx1_nxt[lane][group] = SEL_W'(sel);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit1_r <= '0;
    end else begin
      hit1_r <= hit1_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    idx1_r <= idx1_nxt;
  end

  // remaining priority levels
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
    gec_rul_prio #(
        .OUT_NUM(GROUP2_NUM),
        .IDX_W  (SEL_W)
    ) u_prio2 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hit  (hit1_r[lane]),
        .i_idx  (idx1_r[lane]),
        .o_hit  (hit2[lane]),
        .o_idx  (idx2[lane])
    );

    gec_rul_prio #(
        .OUT_NUM(GROUP3_NUM),
        .IDX_W  (2 * SEL_W)
    ) u_prio3 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hit  (hit2[lane]),
        .i_idx  (idx2[lane]),
        .o_hit  (hit3[lane]),
        .o_idx  (idx3[lane])
    );

    gec_rul_prio #(
        .OUT_NUM(GROUP4_NUM),
        .IDX_W  (3 * SEL_W)
    ) u_prio4 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_hit  (hit3[lane]),
        .i_idx  (idx3[lane]),
        .o_hit  (hit4[lane]),
        .o_idx  (idx4[lane])
    );
  end

  // meta delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
    end else begin
      meta_r <= {meta_r[STAGE_NUM-2:0], i_meta};
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      o_meta[lane]     = meta_r[STAGE_NUM-1][lane];
      o_rule_hit[lane] = hit4[lane][0];
      o_rule[lane]     = idx4[lane][0];
    end
  end

  assign o_cmd_done  = done_r;
  assign o_cmd_rdata = rdata_r;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (RULE_NUM < 1 || RULE_NUM > RULE_MAX || RULE_MAX != RADIX ** 4) begin : g_param_check
    $error("gec_rul: RULE_NUM out of range");
  end

  a_tok_lanes :
  assert property (i_meta[0].tok == i_meta[LANE_NUM-1].tok);

  a_tok_alone :
  assert property (i_meta[0].tok |-> !i_meta[0].valid && !i_meta[LANE_NUM-1].valid);

  a_cmd_addr :
  assert property (cmd_hit |-> i_cmd.addr < TBL_ADDR_W'(RULE_MAX));

  a_cmd_op :
  assert property (cmd_hit |-> i_cmd.op != OP_READ_CLEAR);

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane_assert
    a_hit_valid :
    assert property (o_rule_hit[lane] |-> o_meta[lane].valid);

    a_hit_built :
    assert property (o_rule_hit[lane] |-> int'(o_rule[lane]) < RULE_NUM);
  end

  a_done_pulse :
  assert property (o_cmd_done |=> !o_cmd_done);
`endif
  // pragma translate_on

endmodule
