// The record store is read by none of the queue properties, so the ingress
// proof replaces it with this empty module, and the logic that feeds only the
// records drops out of the model.
module gec_ing_rec
  import gec_pkg::*;
#(
    parameter int LEN_PORT_NUM = SEG_NUM + 1,
    localparam int REC_IDX_W = $clog2(REC_DEPTH),
    localparam int REC_CNT_W = $clog2(REC_DEPTH + 1)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input time_t i_now,

    // sop writes
    input logic    [SEG_NUM-1:0]                i_id_en,
    input logic    [SEG_NUM-1:0][REC_IDX_W-1:0] i_id_rec,
    input handle_t [SEG_NUM-1:0]                i_id_handle,
    input cause_e  [SEG_NUM-1:0]                i_id_cause,
    input logic    [        2:0]                i_alloc_num,
    input logic    [        2:0]                i_commit_num,

    // length and ready time writes
    input logic  [LEN_PORT_NUM-1:0]                i_len_en,
    input logic  [LEN_PORT_NUM-1:0][REC_IDX_W-1:0] i_len_rec,
    input logic  [LEN_PORT_NUM-1:0][      LEN_W:0] i_len_length,
    input logic  [LEN_PORT_NUM-1:0]                i_len_mac_err,
    input logic  [LEN_PORT_NUM-1:0]                i_len_complete,
    input logic  [LEN_PORT_NUM-1:0]                i_len_tvalid,
    input time_t [LEN_PORT_NUM-1:0]                i_len_time,

    // dispatch and age writes
    input logic [LANE_NUM-1:0]                i_disp_en,
    input logic [LANE_NUM-1:0][REC_IDX_W-1:0] i_disp_rec,
    input logic [LANE_NUM-1:0]                i_disp_aged,
    input logic [LANE_NUM-1:0]                i_disp_lane,

    // release
    output logic [SEG_NUM-1:0] o_rel_valid,
    output rec_t [SEG_NUM-1:0] o_rel_rec
);

endmodule
