module gec_act_cnt_props
  import gec_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic       [CNT_PUSH_NUM-1:0] i_push_valid,
    input cnt_entry_t [CNT_PUSH_NUM-1:0] i_push_entry,
    input op_e                           i_cmd_op,
    input rule_idx_t                     i_cmd_rule,
    input logic       [   PKT_CNT_W-1:0] i_cmd_packets,
    input logic       [  BYTE_CNT_W-1:0] i_cmd_bytes,
    input logic                          o_tok_done,
    input counter_t                      o_tok_value,

    // watched rule, held constant by the proof
    input rule_idx_t i_watch_rule
);

  localparam int OCC_W = $clog2(CNT_QUEUE_DEPTH + 1) + 1;
  localparam int AGE_W = 8;

  // rules used by the proof, so that updates collide often
  localparam int RULE_USED = 4;

  // a token reports at most this many cycles after its push: the queue, then
  // the address, data and add stages, and the done register
  localparam int TOK_BOUND = CNT_QUEUE_DEPTH + 4;

  typedef struct packed {
    logic [BYTE_CNT_W-1:0] bytes;
    logic [PKT_CNT_W-1:0]  packets;
  } sum_t;

  rule_idx_t                  watch;

  // abstract counter of the watched rule, in push order
  sum_t                       model_r;
  sum_t                       model_nxt;
  sum_t                       expect_r;
  sum_t                       expect_nxt;
  logic                       tok_push;
  logic      [     OCC_W-1:0] tok_num;
  logic                       tok_pend_r;
  logic                       tok_watch_r;
  logic      [     AGE_W-1:0] tok_age_r;
  logic      [     OCC_W-1:0] occ_r;
  logic      [     OCC_W-1:0] push_num;
  logic                       push_packed;
  logic                       push_rule;
  logic                       cmd_stable;
  logic                       rules_small;
  logic                       value_ok;
  op_e                        cmd_op_r;
  rule_idx_t                  cmd_rule_r;
  logic      [ PKT_CNT_W-1:0] cmd_packets_r;
  logic      [BYTE_CNT_W-1:0] cmd_bytes_r;

`ifdef FORMAL
  assign watch = i_watch_rule;
`else
  rule_idx_t watch_r;
  logic      unused_watch;

  assign unused_watch = ^i_watch_rule;

  // one rule per run, changed at each reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) watch_r <= rule_idx_t'($urandom);
  end

  assign watch = watch_r;
`endif

  // updates and the token in slot order
  always_comb begin
    model_nxt = model_r;
    expect_nxt = expect_r;
    tok_push = 1'b0;
    tok_num = '0;
    push_num = '0;
    push_packed = 1'b1;
    for (int slot = 0; slot < CNT_PUSH_NUM; slot++) begin
      if (slot > 0 && i_push_valid[slot] && !i_push_valid[slot-1]) push_packed = 1'b0;
      if (i_push_valid[slot]) begin
        push_num = push_num + OCC_W'(1);
        if (i_push_entry[slot].tok) begin
          tok_push = 1'b1;
          tok_num  = tok_num + OCC_W'(1);
          if (i_cmd_rule == watch) begin
            expect_nxt = model_nxt;
            if (i_cmd_op == OP_WRITE) begin
              model_nxt.packets = i_cmd_packets;
              model_nxt.bytes   = i_cmd_bytes;
            end else if (i_cmd_op == OP_READ_CLEAR) begin
              model_nxt = '0;
            end
          end
        end else if (i_push_entry[slot].rule == watch) begin
          model_nxt.packets = model_nxt.packets + PKT_CNT_W'(1);
          model_nxt.bytes   = model_nxt.bytes + BYTE_CNT_W'(i_push_entry[slot].length);
        end
      end
    end
    rules_small = 32'(i_cmd_rule) < RULE_USED && 32'(watch) < RULE_USED;
    for (int slot = 0; slot < CNT_PUSH_NUM; slot++) begin
      if (32'(i_push_entry[slot].rule) >= RULE_USED) rules_small = 1'b0;
    end
    push_rule = push_packed && occ_r + push_num <= OCC_W'(CNT_QUEUE_DEPTH) + OCC_W'(occ_r != '0);
    cmd_stable = i_cmd_op == cmd_op_r && i_cmd_rule == cmd_rule_r
        && i_cmd_packets == cmd_packets_r && i_cmd_bytes == cmd_bytes_r;
    value_ok = o_tok_value.packets == expect_r.packets && o_tok_value.bytes == expect_r.bytes;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_r     <= '0;
      expect_r    <= '0;
      occ_r       <= '0;
      tok_pend_r  <= 1'b0;
      tok_watch_r <= 1'b0;
      tok_age_r   <= '0;
    end else begin
      model_r  <= model_nxt;
      expect_r <= expect_nxt;
      occ_r    <= occ_r + push_num - OCC_W'(occ_r != '0);
      if (tok_push) begin
        tok_pend_r  <= 1'b1;
        tok_watch_r <= i_cmd_rule == watch;
        tok_age_r   <= '0;
      end else if (o_tok_done) begin
        tok_pend_r <= 1'b0;
      end else if (tok_pend_r && tok_age_r != '1) begin
        tok_age_r <= tok_age_r + AGE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_push) begin
      cmd_op_r      <= i_cmd_op;
      cmd_rule_r    <= i_cmd_rule;
      cmd_packets_r <= i_cmd_packets;
      cmd_bytes_r   <= i_cmd_bytes;
    end
  end

`ifdef FORMAL
  // reset in the first cycle, watched rule constant
  logic      started_r = 1'b0;
  rule_idx_t watch_past_r;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    watch_past_r <= i_watch_rule;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  m_watch_const :
  assume property (@(posedge i_clk) !started_r || i_watch_rule == watch_past_r);

  // queue room, packed pushes, one token at a time with its command held
  m_push_rule :
  assume property (@(posedge i_clk) !i_rst_n || push_rule);

  m_rules_small :
  assume property (@(posedge i_clk) rules_small);

  m_one_token :
  assume property (@(posedge i_clk) !i_rst_n || !(tok_push && tok_pend_r));

  m_one_token_per_cycle :
  assume property (@(posedge i_clk) !i_rst_n || tok_num <= OCC_W'(1));

  m_cmd_op :
  assume property (@(posedge i_clk) !i_rst_n || !tok_push || i_cmd_op != op_e'(2'd3));

  m_cmd_stable :
  assume property (@(posedge i_clk) !i_rst_n || !tok_pend_r || cmd_stable);

  // the read value equals the abstract counter at the token's place
  f_tok_value :
  assert property (@(posedge i_clk) !i_rst_n || !(o_tok_done && tok_watch_r) || value_ok);

  // one report per token, within the bound
  f_tok_done :
  assert property (@(posedge i_clk) !i_rst_n || !o_tok_done || tok_pend_r);

  f_tok_bound :
  assert property (@(posedge i_clk) !i_rst_n || !tok_pend_r || 32'(tok_age_r) <= TOK_BOUND);
`else
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_tok_value :
  assert property (o_tok_done && tok_watch_r |-> value_ok);

  a_tok_done :
  assert property (o_tok_done |-> tok_pend_r);

  a_tok_bound :
  assert property (tok_pend_r |-> 32'(tok_age_r) <= TOK_BOUND);

  a_push_rule :
  assert property (i_push_valid != '0 |-> push_rule);

  a_one_token :
  assert property (tok_push |-> !tok_pend_r && tok_num == OCC_W'(1));

  a_cmd_stable :
  assert property (tok_pend_r |-> cmd_stable);
`endif

endmodule
