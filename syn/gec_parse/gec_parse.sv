module gec_parse
  import gec_pkg::*;
#(
    parameter int STAGE_NUM = STAGE_MAX,
    parameter int JT_NUM = JT_MAX,
    parameter int UC_NUM = UC_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane inputs
    input lane_in_t [LANE_NUM-1:0]            i_lane_in,
    input logic     [LANE_NUM-1:0][WIN_W-1:0] i_lane_window,

    // lane outputs
    output lane_meta_t [LANE_NUM-1:0]                           o_meta,
    output logic       [LANE_NUM-1:0][CONT_NUM-1:0][CONT_W-1:0] o_cont,
    output logic       [LANE_NUM-1:0][CONT_NUM-1:0]             o_cont_valid,

    // table commands
    input  cmd_t                  i_cmd,
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    output logic                  o_cmd_done,
    output logic [   UCODE_W-1:0] o_cmd_rdata
);

  uc_idx_t [LANE_NUM-1:0][STAGE_NUM-1:0]               uc_idx;
  ucode_t  [LANE_NUM-1:0][STAGE_NUM-1:0]               uc_word;
  logic    [LANE_NUM-1:0][STAGE_NUM-1:0][JT_KEY_W-1:0] jt_key;
  logic    [LANE_NUM-1:0][STAGE_NUM-1:0]               jt_hit;
  uc_idx_t [LANE_NUM-1:0][STAGE_NUM-1:0]               jt_next;
  uc_idx_t [LANE_NUM-1:0]                              start_idx;

  gec_ptb #(
      .STAGE_NUM(STAGE_NUM),
      .JT_NUM   (JT_NUM),
      .UC_NUM   (UC_NUM)
  ) u_ptb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lane_in  (i_lane_in),
      .i_uc_idx   (uc_idx),
      .o_uc_word  (uc_word),
      .i_jt_key   (jt_key),
      .o_jt_hit   (jt_hit),
      .o_jt_next  (jt_next),
      .o_start_idx(start_idx),
      .i_cmd      (i_cmd),
      .i_cmd_data (i_cmd_data),
      .o_cmd_done (o_cmd_done),
      .o_cmd_rdata(o_cmd_rdata)
  );

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
    gec_prs #(
        .STAGE_NUM(STAGE_NUM)
    ) u_prs (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_in        (i_lane_in[lane]),
        .i_window    (i_lane_window[lane]),
        .o_uc_idx    (uc_idx[lane]),
        .i_uc_word   (uc_word[lane]),
        .o_jt_key    (jt_key[lane]),
        .i_jt_hit    (jt_hit[lane]),
        .i_jt_next   (jt_next[lane]),
        .i_start_idx (start_idx[lane]),
        .o_meta      (o_meta[lane]),
        .o_cont      (o_cont[lane]),
        .o_cont_valid(o_cont_valid[lane])
    );
  end

endmodule
