bind gec_ing gec_cover_ing u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_ev   (o_ev)
);

bind gec_prs gec_cover_prs #(
    .STAGE_NUM(STAGE_NUM)
) u_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_in     (i_in),
    .i_uc_word(i_uc_word),
    .i_jt_key (o_jt_key),
    .i_meta   (o_meta)
);

bind gec_act gec_cover_act u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cnt_valid(i_cnt_valid),
    .i_cnt_entry(i_cnt_entry),
    .i_cmd      (i_cmd)
);

bind gec_out gec_cover_out u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_res      (i_res),
    .i_rel_valid(i_rel_valid),
    .i_rel_rec  (i_rel_rec),
    .i_cmd      (i_cmd),
    .i_ev       (o_ev)
);
