module gec_act_cnt_formal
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
    input rule_idx_t                     i_watch_rule
);

  logic     tok_done;
  counter_t tok_value;

  gec_act_cnt u_cnt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_push_valid),
      .i_push_entry (i_push_entry),
      .i_cmd_op     (i_cmd_op),
      .i_cmd_rule   (i_cmd_rule),
      .i_cmd_packets(i_cmd_packets),
      .i_cmd_bytes  (i_cmd_bytes),
      .o_tok_done   (tok_done),
      .o_tok_value  (tok_value)
  );

  gec_act_cnt_props u_props (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_push_valid),
      .i_push_entry (i_push_entry),
      .i_cmd_op     (i_cmd_op),
      .i_cmd_rule   (i_cmd_rule),
      .i_cmd_packets(i_cmd_packets),
      .i_cmd_bytes  (i_cmd_bytes),
      .o_tok_done   (tok_done),
      .o_tok_value  (tok_value),
      .i_watch_rule (i_watch_rule)
  );

endmodule
