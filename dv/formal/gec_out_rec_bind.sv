bind gec_out_rec gec_out_rec_props #(
    .DEPTH   (DEPTH),
    .WIDTH   (WIDTH),
    .PUSH_NUM(PUSH_NUM),
    .POP_NUM (POP_NUM),
    .BANK_NUM(BANK_NUM)
) u_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push_num (i_push_num),
    .i_push_data(i_push_data),
    .i_pop_num  (i_pop_num),
    .o_head     (o_head),
    .o_count    (o_count),
    .o_room     (o_room),
    .i_pick     (1'b0),
    .i_pick_port('0)
);
