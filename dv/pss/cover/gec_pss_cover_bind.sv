bind gec_pss_top gec_pss_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_seg_valid     (i_seg_valid),
    .i_seg_sop       (i_seg_sop),
    .i_close         (close),
    .i_hit           (hit),
    .i_push_num      (push_num),
    .i_lost          (lost_num),
    .i_commit_pending(commit_pending),
    .i_bank_busy     (bank_busy),
    .i_active_bank   (active_bank),
    .i_bvalid        (o_axil_bvalid),
    .i_bresp         (o_axil_bresp)
);
