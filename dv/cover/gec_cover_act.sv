module gec_cover_act
  import gec_pkg::*;
(
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic       [LANE_NUM-1:0][CNT_PUSH_NUM-1:0] i_cnt_valid,
    input cnt_entry_t [LANE_NUM-1:0][CNT_PUSH_NUM-1:0] i_cnt_entry,
    input cmd_t                                        i_cmd
);

  localparam int KEEP_NUM = 2;
  localparam int LIST_NUM = KEEP_NUM + CNT_PUSH_NUM;

  typedef struct packed {
    logic      valid;
    logic      tok;
    rule_idx_t rule;
  } update_t;

  update_t   [LANE_NUM-1:0][KEEP_NUM-1:0] keep_r;
  update_t   [LANE_NUM-1:0][KEEP_NUM-1:0] keep_nxt;
  update_t   [LANE_NUM-1:0][LIST_NUM-1:0] list;
  logic      [LANE_NUM-1:0]               same_lane;
  logic      [LANE_NUM-1:0]               hit_tok_hit;
  logic                                   cross_lane;
  rule_idx_t                              tok_rule;

  assign tok_rule = i_cmd.addr[RULE_IDX_W-1:0];

  // each lane's queue order, the last two pushes of the previous cycle first
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      int count;
      list[lane] = '0;
      for (int k = 0; k < KEEP_NUM; k++) begin
        list[lane][k] = keep_r[lane][k];
      end
      count = KEEP_NUM;
      for (int k = 0; k < CNT_PUSH_NUM; k++) begin
        if (i_cnt_valid[lane][k]) begin
          list[lane][count] = '{
              valid: 1'b1,
              tok: i_cnt_entry[lane][k].tok,
              rule: i_cnt_entry[lane][k].rule
          };
          count++;
        end
      end
      keep_nxt[lane] = '0;
      for (int k = 0; k < KEEP_NUM; k++) begin
        if (count - KEEP_NUM + k >= KEEP_NUM) begin
          keep_nxt[lane][k] = list[lane][count-KEEP_NUM+k];
        end
      end
    end
  end

  // neighbours in one lane
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      same_lane[lane]   = 1'b0;
      hit_tok_hit[lane] = 1'b0;
      for (int p = 0; p + 1 < LIST_NUM; p++) begin
        if (p + 1 >= KEEP_NUM && list[lane][p].valid && list[lane][p+1].valid &&
            !list[lane][p].tok && !list[lane][p+1].tok &&
            list[lane][p].rule == list[lane][p+1].rule) begin
          same_lane[lane] = 1'b1;
        end
      end
      for (int p = 0; p + 2 < LIST_NUM; p++) begin
        if (p + 2 >= KEEP_NUM && list[lane][p].valid && list[lane][p+1].valid &&
            list[lane][p+2].valid && !list[lane][p].tok && list[lane][p+1].tok &&
            !list[lane][p+2].tok && list[lane][p].rule == list[lane][p+2].rule &&
            i_cmd.table_id == TBL_COUNTER && tok_rule == list[lane][p].rule) begin
          hit_tok_hit[lane] = 1'b1;
        end
      end
    end
  end

  // one rule in both lanes in this cycle or the one before
  always_comb begin
    cross_lane = 1'b0;
    for (int p = KEEP_NUM; p < LIST_NUM; p++) begin
      for (int q = 0; q < LIST_NUM; q++) begin
        if (list[0][p].valid && !list[0][p].tok && list[1][q].valid && !list[1][q].tok &&
            list[0][p].rule == list[1][q].rule) begin
          cross_lane = 1'b1;
        end
        if (list[1][p].valid && !list[1][p].tok && list[0][q].valid && !list[0][q].tok &&
            list[1][p].rule == list[0][q].rule) begin
          cross_lane = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r <= '0;
    end else begin
      keep_r <= keep_nxt;
    end
  end

  cp_rule_b2b_lane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |same_lane);

  cp_rule_b2b_cross :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cross_lane);

  cp_rule_hit_token_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |hit_tok_hit);

endmodule
