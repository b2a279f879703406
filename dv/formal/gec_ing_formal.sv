module gec_ing_formal
  import gec_pkg::*;
#(
    parameter int HQ_NUM = 4
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic [SEG_NUM-1:0]               i_seg_valid,
    input logic [SEG_NUM-1:0][   SEG_W-1:0] i_seg_data,
    input logic [SEG_NUM-1:0]               i_seg_sop,
    input logic [SEG_NUM-1:0]               i_seg_eop,
    input logic [SEG_NUM-1:0][ EMPTY_W-1:0] i_seg_empty,
    input logic [SEG_NUM-1:0]               i_seg_err,
    input logic [SEG_NUM-1:0][HANDLE_W-1:0] i_seg_handle,
    input logic                             i_tok_req
);

  lane_in_t [LANE_NUM-1:0]            lane_in;
  logic     [LANE_NUM-1:0][WIN_W-1:0] lane_window;
  logic     [ SEG_NUM-1:0]            rel_valid;
  rec_t     [ SEG_NUM-1:0]            rel_rec;
  ing_ev_t                            ev;

  // the bound properties watch the queue, so the ports are left open
  gec_ing #(
      .HQ_NUM(HQ_NUM)
  ) u_ing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_seg_valid  (i_seg_valid),
      .i_seg_data   (i_seg_data),
      .i_seg_sop    (i_seg_sop),
      .i_seg_eop    (i_seg_eop),
      .i_seg_empty  (i_seg_empty),
      .i_seg_err    (i_seg_err),
      .i_seg_handle (i_seg_handle),
      .i_tok_req    (i_tok_req),
      .o_lane_in    (lane_in),
      .o_lane_window(lane_window),
      .o_rel_valid  (rel_valid),
      .o_rel_rec    (rel_rec),
      .o_ev         (ev)
  );

endmodule
