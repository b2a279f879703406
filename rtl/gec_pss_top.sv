module gec_pss_top
  import gec_pss_pkg::*;
#(
    parameter int SIG_NUM = SIG_NUM_MAX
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

    // result stream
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

  // ingress to compare and accumulator
  pss_slot_t  [ SEG_NUM-1:0]                   slot;
  pss_track_t [ SEG_NUM-1:0]                   track;
  pss_close_t [CLOSE_NUM-1:0]                  close;
  logic       [ BANK_NUM-1:0]                  bank_busy;
  logic       [CLOSE_NUM_W-1:0]                bus_err_num;
  logic       [CLOSE_NUM_W-1:0]                discard_num;

  // table
  pss_sig_t   [ BANK_NUM-1:0][SIG_NUM_MAX-1:0] sig;
  logic                                        active_bank;
  logic       [ BANK_NUM-1:0][    EPOCH_W-1:0] epoch;
  logic                                        scan_enable;
  logic                                        tbl_write;
  logic       [  SIG_IDX_W-1:0]                tbl_write_sig;
  logic       [ SIG_WORD_W-1:0]                tbl_write_word;
  logic       [AXIL_DATA_W-1:0]                tbl_write_data;
  logic       [AXIL_DATA_W/8-1:0]              tbl_write_strb;
  logic       [  SIG_IDX_W-1:0]                tbl_read_sig;
  logic       [ SIG_WORD_W-1:0]                tbl_read_word;
  logic       [AXIL_DATA_W-1:0]                tbl_read_data;
  logic                                        commit;
  logic                                        commit_pending;
  logic                                        commit_done;

  // compare to accumulator
  pss_hit_t   [ SEG_NUM-1:0]                   hit;

  // accumulator to output
  logic       [CLOSE_NUM_W-1:0]                push_num;
  pss_result_t [CLOSE_NUM-1:0]                 push_data;
  logic       [CLOSE_NUM_W-1:0]                frames_num;
  logic       [CLOSE_NUM_W-1:0]                matched_num;
  logic       [CLOSE_NUM_W-1:0]                mac_err_num;
  logic       [CLOSE_NUM_W-1:0]                lost_num;
  logic       [SIG_NUM_MAX-1:0][  SIG_CNT_W-1:0] sig_count;
  logic       [SIG_NUM_MAX-1:0]                count_clear;
  logic                                        count_clear_all;

  gec_pss_ing u_ing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_seg_valid  (i_seg_valid),
      .i_seg_data   (i_seg_data),
      .i_seg_sop    (i_seg_sop),
      .i_seg_eop    (i_seg_eop),
      .i_seg_empty  (i_seg_empty),
      .i_seg_err    (i_seg_err),
      .i_seg_handle (i_seg_handle),
      .i_active_bank(active_bank),
      .i_epoch      (epoch),
      .i_scan_enable(scan_enable),
      .o_slot       (slot),
      .o_track      (track),
      .o_close      (close),
      .o_bank_busy  (bank_busy),
      .o_bus_err    (bus_err_num),
      .o_discard    (discard_num)
  );

  gec_pss_tbl #(
      .SIG_NUM(SIG_NUM)
  ) u_tbl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_write         (tbl_write),
      .i_write_sig     (tbl_write_sig),
      .i_write_word    (tbl_write_word),
      .i_write_data    (tbl_write_data),
      .i_write_strb    (tbl_write_strb),
      .i_read_sig      (tbl_read_sig),
      .i_read_word     (tbl_read_word),
      .o_read_data     (tbl_read_data),
      .i_commit        (commit),
      .o_commit_pending(commit_pending),
      .o_commit_done   (commit_done),
      .i_bank_busy     (bank_busy),
      .o_active_bank   (active_bank),
      .o_epoch         (epoch),
      .o_sig           (sig)
  );

  for (genvar s = 0; s < SEG_NUM; s++) begin : g_cmp
    gec_pss_cmp #(
        .SIG_NUM(SIG_NUM)
    ) u_cmp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_slot (slot[s]),
        .i_sig  (sig),
        .o_hit  (hit[s])
    );
  end

  gec_pss_acc #(
      .SIG_NUM(SIG_NUM)
  ) u_acc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hit            (hit),
      .i_track          (track),
      .i_close          (close),
      .o_push_num       (push_num),
      .o_push_data      (push_data),
      .o_frames         (frames_num),
      .o_matched        (matched_num),
      .o_mac_err        (mac_err_num),
      .i_count_clear    (count_clear),
      .i_count_clear_all(count_clear_all),
      .o_sig_count      (sig_count)
  );

  gec_pss_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_num   (push_num),
      .i_push_data  (push_data),
      .o_lost       (lost_num),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast)
  );

  gec_pss_csr u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_irq            (o_irq),
      .o_scan_enable    (scan_enable),
      .o_tbl_write      (tbl_write),
      .o_tbl_write_sig  (tbl_write_sig),
      .o_tbl_write_word (tbl_write_word),
      .o_tbl_write_data (tbl_write_data),
      .o_tbl_write_strb (tbl_write_strb),
      .o_tbl_read_sig   (tbl_read_sig),
      .o_tbl_read_word  (tbl_read_word),
      .i_tbl_read_data  (tbl_read_data),
      .o_commit         (commit),
      .i_commit_pending (commit_pending),
      .i_commit_done    (commit_done),
      .i_epoch          (epoch[active_bank]),
      .i_bus_err        (bus_err_num),
      .i_discard        (discard_num),
      .i_frames         (frames_num),
      .i_matched        (matched_num),
      .i_mac_err        (mac_err_num),
      .i_lost           (lost_num),
      .i_sig_count      (sig_count),
      .o_count_clear    (count_clear),
      .o_count_clear_all(count_clear_all)
  );

endmodule
