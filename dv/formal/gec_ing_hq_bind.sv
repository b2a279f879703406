bind gec_ing_hq gec_ing_hq_props #(
    .HQ_NUM(HQ_NUM)
) u_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_push_num (i_push_num),
    .i_tok_req  (i_tok_req),
    .i_tok_seq  (i_tok_seq),
    .i_sop_en   (i_sop_en),
    .i_sop_seq  (i_sop_seq),
    .o_lane_in  (o_lane_in),
    .o_disp_en  (o_disp_en),
    .o_disp_aged(o_disp_aged),
    .o_disp_lane(o_disp_lane),
    .i_pick     (i_data[0][0]),
    .i_pick_port(i_data[0][2:1])
);
