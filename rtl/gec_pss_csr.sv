module gec_pss_csr
  import gec_pss_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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
    output logic                     o_irq,

    // control
    output logic o_scan_enable,

    // table
    output logic                     o_tbl_write,
    output logic [    SIG_IDX_W-1:0] o_tbl_write_sig,
    output logic [   SIG_WORD_W-1:0] o_tbl_write_word,
    output logic [  AXIL_DATA_W-1:0] o_tbl_write_data,
    output logic [AXIL_DATA_W/8-1:0] o_tbl_write_strb,
    output logic [    SIG_IDX_W-1:0] o_tbl_read_sig,
    output logic [   SIG_WORD_W-1:0] o_tbl_read_word,
    input  logic [  AXIL_DATA_W-1:0] i_tbl_read_data,
    output logic                     o_commit,
    input  logic                     i_commit_pending,
    input  logic                     i_commit_done,
    input  logic [      EPOCH_W-1:0] i_epoch,

    // events
    input logic [CLOSE_NUM_W-1:0] i_bus_err,
    input logic [CLOSE_NUM_W-1:0] i_discard,
    input logic [CLOSE_NUM_W-1:0] i_frames,
    input logic [CLOSE_NUM_W-1:0] i_matched,
    input logic [CLOSE_NUM_W-1:0] i_mac_err,
    input logic [CLOSE_NUM_W-1:0] i_lost,

    // signature counters
    input  logic [SIG_NUM_MAX-1:0][SIG_CNT_W-1:0] i_sig_count,
    output logic [SIG_NUM_MAX-1:0]                o_count_clear,
    output logic                                  o_count_clear_all
);

  localparam int DATA_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int HIGH_W = STAT_W - DATA_W;
  localparam int COUNT_HIGH_W = SIG_CNT_W - DATA_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // address map
  // The low 2 KiB holds 256-byte pages of registers. The upper half is the
  // table, 64 bytes per signature.
  localparam int WORD_LSB = 2;
  localparam int PAGE_LSB = 8;
  localparam int PAGE_W = AXIL_ADDR_W - PAGE_LSB;
  localparam int INDEX_W = PAGE_LSB - WORD_LSB;
  localparam int PAIR_W = INDEX_W - 1;
  localparam int TABLE_BIT = AXIL_ADDR_W - 1;
  localparam int TABLE_WORD_LSB = WORD_LSB;
  localparam int TABLE_SIG_LSB = TABLE_WORD_LSB + SIG_WORD_W;
  localparam logic [PAGE_W-1:0] PAGE_CTRL = 4'h0;
  localparam logic [PAGE_W-1:0] PAGE_STAT = 4'h1;
  localparam logic [PAGE_W-1:0] PAGE_COUNT = 4'h2;
  localparam logic [INDEX_W-1:0] REG_ID = 6'h00;
  localparam logic [INDEX_W-1:0] REG_VERSION = 6'h01;
  localparam logic [INDEX_W-1:0] REG_CTRL = 6'h02;
  localparam logic [INDEX_W-1:0] REG_COMMIT = 6'h03;
  localparam logic [INDEX_W-1:0] REG_STATUS = 6'h04;
  localparam logic [INDEX_W-1:0] REG_IRQ_STATUS = 6'h05;
  localparam logic [INDEX_W-1:0] REG_IRQ_ENABLE = 6'h06;

  // register fields
  localparam int CTRL_SCAN_ENABLE = 0;
  localparam int CTRL_STATS_CLEAR = 1;
  localparam int COMMIT_REQUEST = 0;
  localparam int STATUS_PENDING = 0;
  localparam int STATUS_EPOCH_LSB = 8;

  // write channel
  logic                                            wr_ready_r;
  logic                                            wr_ready_nxt;
  logic                                            wr_fire;
  logic [AXIL_ADDR_W-1:WORD_LSB]                   wr_addr_r;
  logic [            DATA_W-1:0]                   wr_data_r;
  logic [            STRB_W-1:0]                   wr_strb_r;
  logic [            DATA_W-1:0]                   wr_bits;
  logic [            PAGE_W-1:0]                   wr_page;
  logic [           INDEX_W-1:0]                   wr_index;
  logic                                            wr_reg;
  logic                                            wr_count_low;
  logic                                            bvalid_r;
  logic [                   1:0]                   bresp_r;

  // read channel
  logic                                            rd_ready_r;
  logic                                            rd_ready_nxt;
  logic                                            rd_fire;
  logic [AXIL_ADDR_W-1:WORD_LSB]                   rd_addr_r;
  logic                                            rd_table;
  logic [            PAGE_W-1:0]                   rd_page;
  logic [           INDEX_W-1:0]                   rd_index;
  logic [            PAIR_W-1:0]                   rd_pair;
  logic                                            rd_high;
  logic [            DATA_W-1:0]                   read_value;
  logic [          STAT_NUM-1:0]                   stat_low_read;
  logic                                            count_low_read;
  logic                                            rvalid_r;
  logic [            DATA_W-1:0]                   rdata_r;

  // control, commit and table writes
  logic                                            ctrl_write;
  logic                                            scan_enable_r;
  logic                                            scan_enable_port_r;
  logic                                            stats_clear;
  logic                                            commit_request;
  logic                                            commit_accept;
  logic                                            table_request;
  logic                                            refuse;
  logic                                            commit_r;

  // statistics and counter latches
  logic [          STAT_NUM-1:0][ CLOSE_NUM_W-1:0] stat_inc;
  logic [          STAT_NUM-1:0][      STAT_W-1:0] stat_nxt;
  logic [          STAT_NUM-1:0][      STAT_W-1:0] stat_r;
  logic [          STAT_NUM-1:0][      HIGH_W-1:0] stat_high_r;
  logic [       SIG_NUM_MAX-1:0][COUNT_HIGH_W-1:0] count_high_r;

  // interrupts
  logic [           IRQ_NUM-1:0]                   irq_event;
  logic [           IRQ_NUM-1:0]                   irq_clear;
  logic [           IRQ_NUM-1:0]                   irq_status_nxt;
  logic [           IRQ_NUM-1:0]                   irq_status_r;
  logic [           IRQ_NUM-1:0]                   irq_enable_nxt;
  logic [           IRQ_NUM-1:0]                   irq_enable_r;
  logic                                            irq_r;

  // write handshake
  // Ready rises in the cycle after both AW and W are seen, and the payload is
  // captured then. AXI holds it stable until the handshake.
  assign wr_fire = o_axil_awready && i_axil_awvalid && i_axil_wvalid;
  assign wr_ready_nxt = i_axil_awvalid && i_axil_wvalid && !wr_ready_r &&
                        (!bvalid_r || i_axil_bready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ready_r <= 1'b0;
      bvalid_r   <= 1'b0;
      bresp_r    <= RESP_OKAY;
    end else begin
      wr_ready_r <= wr_ready_nxt;
      if (wr_fire) begin
        bvalid_r <= 1'b1;
        bresp_r  <= refuse ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_ready_nxt) begin
      wr_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:WORD_LSB];
      wr_data_r <= i_axil_wdata;
      wr_strb_r <= i_axil_wstrb;
    end
  end

  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      wr_bits[lane*8+:8] = {8{wr_strb_r[lane]}};
    end
  end

  // write decode
  assign wr_page = wr_addr_r[AXIL_ADDR_W-1:PAGE_LSB];
  assign wr_index = wr_addr_r[PAGE_LSB-1:WORD_LSB];
  assign wr_reg = wr_fire && (wr_page == PAGE_CTRL);
  assign wr_count_low = wr_fire && (wr_page == PAGE_COUNT) && !wr_index[0];
  assign ctrl_write = wr_reg && (wr_index == REG_CTRL);
  assign stats_clear = ctrl_write && wr_strb_r[CTRL_STATS_CLEAR/8] && wr_data_r[CTRL_STATS_CLEAR];
  assign commit_request = wr_reg && (wr_index == REG_COMMIT) &&
                          wr_strb_r[COMMIT_REQUEST/8] && wr_data_r[COMMIT_REQUEST];
  assign table_request = wr_fire && wr_addr_r[TABLE_BIT];
  assign refuse = (commit_request || table_request) && i_commit_pending;
  assign commit_accept = commit_request && !i_commit_pending;

  // read handshake
  assign rd_fire = o_axil_arready && i_axil_arvalid;
  assign rd_ready_nxt = i_axil_arvalid && !rd_ready_r && (!rvalid_r || i_axil_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ready_r <= 1'b0;
      rvalid_r   <= 1'b0;
    end else begin
      rd_ready_r <= rd_ready_nxt;
      if (rd_fire) begin
        rvalid_r <= 1'b1;
      end else if (i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_ready_nxt) begin
      rd_addr_r <= i_axil_araddr[AXIL_ADDR_W-1:WORD_LSB];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      rdata_r <= read_value;
    end
  end

  // read decode
  assign rd_table = rd_addr_r[TABLE_BIT];
  assign rd_page  = rd_addr_r[AXIL_ADDR_W-1:PAGE_LSB];
  assign rd_index = rd_addr_r[PAGE_LSB-1:WORD_LSB];
  assign rd_pair  = rd_index[INDEX_W-1:1];
  assign rd_high  = rd_index[0];

  // read mux, state before this cycle's writes
  always_comb begin
    read_value     = '0;
    stat_low_read  = '0;
    count_low_read = 1'b0;
    if (rd_table) begin
      read_value = i_tbl_read_data;
    end else begin
      unique case (rd_page)
        PAGE_CTRL: begin
          unique case (rd_index)
            REG_ID:         read_value = ID_VALUE;
            REG_VERSION:    read_value = VERSION_VALUE;
            REG_CTRL:       read_value[CTRL_SCAN_ENABLE] = scan_enable_r;
            REG_STATUS: begin
              read_value[STATUS_PENDING] = i_commit_pending;
              read_value[STATUS_EPOCH_LSB+:EPOCH_W] = i_epoch;
            end
            REG_IRQ_STATUS: read_value = DATA_W'(irq_status_r);
            REG_IRQ_ENABLE: read_value = DATA_W'(irq_enable_r);
            default:        read_value = '0;
          endcase
        end
        PAGE_STAT: begin
          for (int stat = 0; stat < STAT_NUM; stat++) begin
            if (rd_pair == PAIR_W'(stat)) begin
              read_value = rd_high ? DATA_W'(stat_high_r[stat]) : stat_r[stat][DATA_W-1:0];
              stat_low_read[stat] = !rd_high;
            end
          end
        end
        PAGE_COUNT: begin
          read_value = rd_high ? DATA_W'(count_high_r[rd_pair]) : i_sig_count[rd_pair][DATA_W-1:0];
          count_low_read = !rd_high;
        end
        default: read_value = '0;
      endcase
    end
  end

  // control
  // The ingress latches SCAN_ENABLE one cycle after a frame's SOP, so the port
  // copy lags the register by a cycle, as the commit pulse does. A frame with
  // its SOP in the acceptance cycle then keeps the old value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_enable_r      <= 1'b0;
      scan_enable_port_r <= 1'b0;
      commit_r           <= 1'b0;
    end else begin
      if (ctrl_write && wr_strb_r[CTRL_SCAN_ENABLE/8]) begin
        scan_enable_r <= wr_data_r[CTRL_SCAN_ENABLE];
      end
      scan_enable_port_r <= scan_enable_r;
      commit_r           <= commit_accept;
    end
  end

  // statistics
  always_comb begin
    stat_inc               = '0;
    stat_inc[STAT_FRAMES]  = i_frames;
    stat_inc[STAT_MATCHED] = i_matched;
    stat_inc[STAT_LOST]    = i_lost;
    stat_inc[STAT_BUS_ERR] = i_bus_err;
    stat_inc[STAT_DISCARD] = i_discard;
    stat_inc[STAT_MAC_ERR] = i_mac_err;
  end

  // clear first, then count this cycle's events
  always_comb begin
    for (int stat = 0; stat < STAT_NUM; stat++) begin
      stat_nxt[stat] = (stats_clear ? '0 : stat_r[stat]) + STAT_W'(stat_inc[stat]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r      <= '0;
      stat_high_r <= '0;
    end else begin
      stat_r <= stat_nxt;
      for (int stat = 0; stat < STAT_NUM; stat++) begin
        if (rd_fire && stat_low_read[stat]) begin
          stat_high_r[stat] <= stat_r[stat][STAT_W-1:DATA_W];
        end
      end
    end
  end

  // signature counter latches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_high_r <= '0;
    end else begin
      for (int count = 0; count < SIG_NUM_MAX; count++) begin
        if (rd_fire && count_low_read && (rd_pair == PAIR_W'(count))) begin
          count_high_r[count] <= i_sig_count[count][SIG_CNT_W-1:DATA_W];
        end
      end
    end
  end

  always_comb begin
    for (int count = 0; count < SIG_NUM_MAX; count++) begin
      o_count_clear[count] = wr_count_low && (wr_index[INDEX_W-1:1] == PAIR_W'(count));
    end
  end

  // interrupts
  always_comb begin
    irq_event                  = '0;
    irq_event[IRQ_COMMIT_DONE] = i_commit_done;
    irq_event[IRQ_REFUSED]     = wr_fire && refuse;
    irq_event[IRQ_LOST]        = |i_lost;
    irq_event[IRQ_BUS_ERR]     = |i_bus_err;
    irq_event[IRQ_DISCARD]     = |i_discard;
  end

  assign irq_clear = (wr_reg && (wr_index == REG_IRQ_STATUS)) ? IRQ_NUM'(wr_data_r & wr_bits) : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (wr_reg && (wr_index == REG_IRQ_ENABLE)) begin
      irq_enable_nxt = IRQ_NUM'((DATA_W'(irq_enable_r) & ~wr_bits) | (wr_data_r & wr_bits));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
    end
  end

  // outputs
  // Handshake outputs and the interrupt are gated by the reset input as well,
  // so that they are low in the first reset cycle, before the flops clear.
  assign o_axil_awready    = wr_ready_r && i_rst_n;
  assign o_axil_wready     = wr_ready_r && i_rst_n;
  assign o_axil_bvalid     = bvalid_r && i_rst_n;
  assign o_axil_bresp      = bresp_r;
  assign o_axil_arready    = rd_ready_r && i_rst_n;
  assign o_axil_rvalid     = rvalid_r && i_rst_n;
  assign o_axil_rdata      = rdata_r;
  assign o_axil_rresp      = RESP_OKAY;
  assign o_irq             = irq_r && i_rst_n;
  assign o_scan_enable     = scan_enable_port_r;
  assign o_tbl_write       = table_request && !i_commit_pending;
  assign o_tbl_write_sig   = wr_addr_r[TABLE_SIG_LSB+:SIG_IDX_W];
  assign o_tbl_write_word  = wr_addr_r[TABLE_WORD_LSB+:SIG_WORD_W];
  assign o_tbl_write_data  = wr_data_r;
  assign o_tbl_write_strb  = wr_strb_r;
  assign o_tbl_read_sig    = rd_addr_r[TABLE_SIG_LSB+:SIG_IDX_W];
  assign o_tbl_read_word   = rd_addr_r[TABLE_WORD_LSB+:SIG_WORD_W];
  assign o_commit          = commit_r;
  assign o_count_clear_all = stats_clear;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // axi4-lite master holds its requests
  a_aw_stable :
  assert property (i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(i_axil_awaddr));

  a_w_stable :
  assert property (i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ));

  a_ar_stable :
  assert property (i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(i_axil_araddr));

  // slave holds its responses
  a_b_stable :
  assert property (o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(o_axil_bresp));

  a_r_stable :
  assert property (o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(o_axil_rdata));

  // aw and w are taken together, one response at a time
  a_aw_w_together :
  assert property (o_axil_awready == o_axil_wready);

  a_write_ready_valid :
  assert property (o_axil_awready |-> i_axil_awvalid && i_axil_wvalid);

  a_one_write :
  assert property (wr_fire |-> !o_axil_bvalid);

  a_one_read :
  assert property (rd_fire |-> !o_axil_rvalid);

  // refused writes answer slverr and change nothing
  a_refuse_resp :
  assert property (wr_fire && refuse |=> o_axil_bresp == RESP_SLVERR);

  a_refuse_quiet :
  assert property (refuse |-> !o_tbl_write && !commit_accept);

  // the table reports pending from the pulse cycle on
  a_commit_pulse :
  assert property (o_commit |=> !o_commit);

  a_commit_pending :
  assert property (o_commit |-> i_commit_pending);

  a_write_idle :
  assert property (o_tbl_write |-> !i_commit_pending && !o_commit);

  a_done_pending :
  assert property (i_commit_done |-> i_commit_pending);

  a_count_clear_one :
  assert property ($onehot0(o_count_clear));
`endif
  // pragma translate_on

endmodule
