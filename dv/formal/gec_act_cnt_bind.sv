bind gec_act_cnt gec_act_cnt_props u_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (i_push_valid),
    .i_push_entry (i_push_entry),
    .i_cmd_op     (i_cmd_op),
    .i_cmd_rule   (i_cmd_rule),
    .i_cmd_packets(i_cmd_packets),
    .i_cmd_bytes  (i_cmd_bytes),
    .o_tok_done   (o_tok_done),
    .o_tok_value  (o_tok_value),
    .i_watch_rule ('0)
);
