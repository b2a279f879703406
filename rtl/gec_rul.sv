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

  // bank split
  localparam int BANK_RULES = 16;
  localparam int BANK_NUM = RULE_MAX / BANK_RULES;
  localparam int ENTRY_IDX_W = $clog2(BANK_RULES);
  localparam int BANK_IDX_W = RULE_IDX_W - ENTRY_IDX_W;

  // command decode
  logic                                                           cmd_hit;
  logic                                                           cmd_write;
  rule_t                                                          cmd_wdata;
  logic       [ BANK_IDX_W-1:0]                                   cmd_bank;
  logic       [ENTRY_IDX_W-1:0]                                   cmd_entry;
  rule_t      [   BANK_NUM-1:0]                                   bank_rdata;
  rule_t                                                          read_entry;
  logic                                                           done_r;
  rule_t                                                          rdata_r;
  logic                                                           unused_cmd;

  // lane pipeline
  lane_meta_t [  STAGE_NUM-1:0][  LANE_NUM-1:0]                   meta_r;
  logic       [   LANE_NUM-1:0][  RULE_MAX-1:0][RULE_SEG_NUM-1:0] seg_hit_r;
  logic       [   LANE_NUM-1:0][  RULE_MAX-1:0]                   rule_match;
  logic       [   LANE_NUM-1:0][GROUP1_NUM-1:0]                   hit1_nxt;
  logic       [   LANE_NUM-1:0][GROUP1_NUM-1:0][       SEL_W-1:0] idx1_nxt;
  logic       [   LANE_NUM-1:0][GROUP1_NUM-1:0]                   hit1_r;
  logic       [   LANE_NUM-1:0][GROUP1_NUM-1:0][       SEL_W-1:0] idx1_r;
  logic       [   LANE_NUM-1:0][GROUP2_NUM-1:0]                   hit2;
  logic       [   LANE_NUM-1:0][GROUP2_NUM-1:0][     2*SEL_W-1:0] idx2;
  logic       [   LANE_NUM-1:0][GROUP3_NUM-1:0]                   hit3;
  logic       [   LANE_NUM-1:0][GROUP3_NUM-1:0][     3*SEL_W-1:0] idx3;
  logic       [   LANE_NUM-1:0][GROUP4_NUM-1:0]                   hit4;
  logic       [   LANE_NUM-1:0][GROUP4_NUM-1:0][     4*SEL_W-1:0] idx4;

  // token at the compare cycle
  assign cmd_hit = i_meta[0].tok && (i_cmd.table_id == TBL_RULE);
  assign cmd_write = cmd_hit && (i_cmd.op == OP_WRITE);
  assign cmd_wdata = i_cmd_data[RULE_W-1:0];
  assign unused_cmd = ^{i_cmd_data[CMD_DATA_W-1:RULE_W], i_cmd.addr[TBL_ADDR_W-1:RULE_IDX_W]};

  // table access by bank and entry
  assign cmd_bank = i_cmd.addr[ENTRY_IDX_W+:BANK_IDX_W];
  assign cmd_entry = i_cmd.addr[ENTRY_IDX_W-1:0];

  assign read_entry = bank_rdata[cmd_bank];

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

  // rule banks, segment compare
  for (genvar bank = 0; bank < BANK_NUM; bank++) begin : g_bank
    localparam int BUILT_NUM = RULE_NUM - bank * BANK_RULES;

    if (BUILT_NUM > 0) begin : g_built
      logic                                                  write;
      logic [LANE_NUM-1:0][BANK_RULES-1:0][RULE_SEG_NUM-1:0] seg_hit;

      assign write = cmd_write && (cmd_bank == BANK_IDX_W'(bank));

      gec_rul_bank #(
          .ENTRY_MAX(BANK_RULES),
          .ENTRY_NUM(BUILT_NUM < BANK_RULES ? BUILT_NUM : BANK_RULES)
      ) u_bank (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_write  (write),
          .i_entry  (cmd_entry),
          .i_wdata  (cmd_wdata),
          .o_rdata  (bank_rdata[bank]),
          .i_crit   (i_crit),
          .o_seg_hit(seg_hit)
      );

      for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
        assign seg_hit_r[lane][bank*BANK_RULES+:BANK_RULES] = seg_hit[lane];
      end
    end else begin : g_absent
      assign bank_rdata[bank] = '0;

      for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
        assign seg_hit_r[lane][bank*BANK_RULES+:BANK_RULES] = '0;
      end
    end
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

  if (RULE_NUM < 1 || RULE_NUM > RULE_MAX || RULE_MAX != RADIX ** 4 ||
      RULE_MAX % BANK_RULES != 0) begin : g_param_check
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
