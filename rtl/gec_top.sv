module gec_top
  import gec_pkg::*;
#(
    parameter int STAGE_NUM = STAGE_MAX,
    parameter int JT_NUM = JT_MAX,
    parameter int UC_NUM = UC_MAX,
    parameter int CRIT_PER_BANK = CRIT_PER_BANK_MAX,
    parameter int RULE_NUM = RULE_MAX,
    parameter int HQ_NUM = HQ_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // mac bus
    input logic [SEG_NUM-1:0]               i_seg_valid,
    input logic [SEG_NUM-1:0][   SEG_W-1:0] i_seg_data,
    input logic [SEG_NUM-1:0]               i_seg_sop,
    input logic [SEG_NUM-1:0]               i_seg_eop,
    input logic [SEG_NUM-1:0][ EMPTY_W-1:0] i_seg_empty,
    input logic [SEG_NUM-1:0]               i_seg_err,
    input logic [SEG_NUM-1:0][HANDLE_W-1:0] i_seg_handle,

    // descriptor stream
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                   o_axis_tlast,

    // host
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,

    output logic o_irq
);

  // host commands
  cmd_t                                                        cmd;
  logic       [CMD_DATA_W-1:0]                                 cmd_data;
  logic                                                        tok_req;
  logic                                                        ptb_done;
  logic       [   UCODE_W-1:0]                                 ptb_rdata;
  logic                                                        crt_done;
  logic       [    CRIT_W-1:0]                                 crt_rdata;
  logic                                                        rul_done;
  logic       [    RULE_W-1:0]                                 rul_rdata;
  logic                                                        act_done;
  logic       [ COUNTER_W-1:0]                                 act_rdata;
  logic                                                        out_done;
  logic       [  ACTION_W-1:0]                                 out_rdata;

  // lane inputs and frame records
  lane_in_t   [  LANE_NUM-1:0]                                 lane_in;
  logic       [  LANE_NUM-1:0][       WIN_W-1:0]               lane_window;
  logic       [   SEG_NUM-1:0]                                 rel_valid;
  rec_t       [   SEG_NUM-1:0]                                 rel_rec;
  ing_ev_t                                                     ing_ev;

  // parser tables
  uc_idx_t    [  LANE_NUM-1:0][   STAGE_NUM-1:0]               uc_idx;
  ucode_t     [  LANE_NUM-1:0][   STAGE_NUM-1:0]               uc_word;
  logic       [  LANE_NUM-1:0][   STAGE_NUM-1:0][JT_KEY_W-1:0] jt_key;
  logic       [  LANE_NUM-1:0][   STAGE_NUM-1:0]               jt_hit;
  uc_idx_t    [  LANE_NUM-1:0][   STAGE_NUM-1:0]               jt_next;
  uc_idx_t    [  LANE_NUM-1:0]                                 start_idx;

  // lane pipeline
  lane_meta_t [  LANE_NUM-1:0]                                 prs_meta;
  logic       [  LANE_NUM-1:0][    CONT_NUM-1:0][  CONT_W-1:0] prs_cont;
  logic       [  LANE_NUM-1:0][    CONT_NUM-1:0]               prs_cont_valid;
  lane_meta_t [  LANE_NUM-1:0]                                 crt_meta;
  logic       [  LANE_NUM-1:0][    CRIT_MAX-1:0]               crt_crit;
  lane_meta_t [  LANE_NUM-1:0]                                 rul_meta;
  logic       [  LANE_NUM-1:0]                                 rul_hit;
  rule_idx_t  [  LANE_NUM-1:0]                                 rul_rule;
  lane_res_t  [  LANE_NUM-1:0]                                 act_res;

  // counter updates
  logic       [  LANE_NUM-1:0][CNT_PUSH_NUM-1:0]               cnt_valid;
  cnt_entry_t [  LANE_NUM-1:0][CNT_PUSH_NUM-1:0]               cnt_entry;
  out_ev_t                                                     out_ev;

  gec_csr u_csr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_cmd         (cmd),
      .o_cmd_data    (cmd_data),
      .o_tok_req     (tok_req),
      .i_ptb_done    (ptb_done),
      .i_ptb_rdata   (ptb_rdata),
      .i_crt_done    (crt_done),
      .i_crt_rdata   (crt_rdata),
      .i_rul_done    (rul_done),
      .i_rul_rdata   (rul_rdata),
      .i_act_done    (act_done),
      .i_act_rdata   (act_rdata),
      .i_out_done    (out_done),
      .i_out_rdata   (out_rdata),
      .i_tok_exit    (act_res[0].meta.tok),
      .i_ing_ev      (ing_ev),
      .i_out_ev      (out_ev),
      .o_irq         (o_irq)
  );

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
      .i_tok_req    (tok_req),
      .o_lane_in    (lane_in),
      .o_lane_window(lane_window),
      .o_rel_valid  (rel_valid),
      .o_rel_rec    (rel_rec),
      .o_ev         (ing_ev)
  );

  gec_ptb #(
      .STAGE_NUM(STAGE_NUM),
      .JT_NUM   (JT_NUM),
      .UC_NUM   (UC_NUM)
  ) u_ptb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_lane_in  (lane_in),
      .i_uc_idx   (uc_idx),
      .o_uc_word  (uc_word),
      .i_jt_key   (jt_key),
      .o_jt_hit   (jt_hit),
      .o_jt_next  (jt_next),
      .o_start_idx(start_idx),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (ptb_done),
      .o_cmd_rdata(ptb_rdata)
  );

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
    gec_prs #(
        .STAGE_NUM(STAGE_NUM)
    ) u_prs (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_in        (lane_in[lane]),
        .i_window    (lane_window[lane]),
        .o_uc_idx    (uc_idx[lane]),
        .i_uc_word   (uc_word[lane]),
        .o_jt_key    (jt_key[lane]),
        .i_jt_hit    (jt_hit[lane]),
        .i_jt_next   (jt_next[lane]),
        .i_start_idx (start_idx[lane]),
        .o_meta      (prs_meta[lane]),
        .o_cont      (prs_cont[lane]),
        .o_cont_valid(prs_cont_valid[lane])
    );
  end

  gec_crt #(
      .CRIT_PER_BANK(CRIT_PER_BANK)
  ) u_crt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_meta      (prs_meta),
      .i_cont      (prs_cont),
      .i_cont_valid(prs_cont_valid),
      .o_meta      (crt_meta),
      .o_crit      (crt_crit),
      .i_cmd       (cmd),
      .i_cmd_data  (cmd_data),
      .o_cmd_done  (crt_done),
      .o_cmd_rdata (crt_rdata)
  );

  gec_rul #(
      .RULE_NUM(RULE_NUM)
  ) u_rul (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_meta     (crt_meta),
      .i_crit     (crt_crit),
      .o_meta     (rul_meta),
      .o_rule_hit (rul_hit),
      .o_rule     (rul_rule),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (rul_done),
      .o_cmd_rdata(rul_rdata)
  );

  gec_act u_act (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_meta     (rul_meta),
      .i_rule_hit (rul_hit),
      .i_rule     (rul_rule),
      .o_res      (act_res),
      .i_cnt_valid(cnt_valid),
      .i_cnt_entry(cnt_entry),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (act_done),
      .o_cmd_rdata(act_rdata)
  );

  gec_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_res        (act_res),
      .i_rel_valid  (rel_valid),
      .i_rel_rec    (rel_rec),
      .o_cnt_valid  (cnt_valid),
      .o_cnt_entry  (cnt_entry),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .i_cmd        (cmd),
      .i_cmd_data   (cmd_data),
      .o_cmd_done   (out_done),
      .o_cmd_rdata  (out_rdata),
      .o_ev         (out_ev)
  );

endmodule
