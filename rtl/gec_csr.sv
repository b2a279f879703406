module gec_csr
  import gec_pkg::*;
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

    // table commands
    output cmd_t                  o_cmd,
    output logic [CMD_DATA_W-1:0] o_cmd_data,
    output logic                  o_tok_req,
    input  logic                  i_ptb_done,
    input  logic [   UCODE_W-1:0] i_ptb_rdata,
    input  logic                  i_crt_done,
    input  logic [    CRIT_W-1:0] i_crt_rdata,
    input  logic                  i_rul_done,
    input  logic [    RULE_W-1:0] i_rul_rdata,
    input  logic                  i_act_done,
    input  logic [ COUNTER_W-1:0] i_act_rdata,
    input  logic                  i_out_done,
    input  logic [  ACTION_W-1:0] i_out_rdata,
    input  logic                  i_tok_exit,

    // events
    input  ing_ev_t i_ing_ev,
    input  out_ev_t i_out_ev,
    output logic    o_irq
);

  localparam int DATA_W = AXIL_DATA_W;
  localparam int STRB_W = AXIL_DATA_W / 8;
  localparam int INDEX_LSB = 2;
  localparam int INDEX_W = 6;
  localparam int REGION_LSB = INDEX_LSB + INDEX_W;
  localparam int REGION_W = 2;
  localparam int PAGE_LSB = REGION_LSB + REGION_W;
  localparam int STAT_IDX_W = INDEX_W - 1;
  localparam int INC_W = 3;
  localparam int TBL_SIZE_W = TBL_ADDR_W + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // address map, 256-byte regions in the low 1 KiB
  localparam logic [REGION_W-1:0] REGION_CTRL = 2'd0;
  localparam logic [REGION_W-1:0] REGION_DATA = 2'd1;
  localparam logic [REGION_W-1:0] REGION_RDATA = 2'd2;
  localparam logic [REGION_W-1:0] REGION_STAT = 2'd3;
  localparam logic [INDEX_W-1:0] WORD_ID = 6'h00;
  localparam logic [INDEX_W-1:0] WORD_VERSION = 6'h01;
  localparam logic [INDEX_W-1:0] WORD_CTRL = 6'h02;
  localparam logic [INDEX_W-1:0] WORD_STATUS = 6'h03;
  localparam logic [INDEX_W-1:0] WORD_CMD = 6'h04;
  localparam logic [INDEX_W-1:0] WORD_IRQ_STATUS = 6'h05;
  localparam logic [INDEX_W-1:0] WORD_IRQ_ENABLE = 6'h06;

  // register fields
  localparam int CTRL_STATS_CLEAR = 0;
  localparam int STATUS_BUSY = 0;
  localparam int CMD_TABLE_LSB = 0;
  localparam int CMD_OP_LSB = 4;
  localparam int CMD_ADDR_LSB = 8;

  // write channel
  logic                                       wr_ready_r;
  logic                                       wr_ready_nxt;
  logic                                       wr_fire;
  logic [AXIL_ADDR_W-1:INDEX_LSB]             wr_addr_r;
  logic [             DATA_W-1:0]             wr_data_r;
  logic [             STRB_W-1:0]             wr_strb_r;
  logic [             DATA_W-1:0]             wr_bits;
  logic                                       wr_page0;
  logic                                       wr_ctrl;
  logic [           REGION_W-1:0]             wr_region;
  logic [            INDEX_W-1:0]             wr_index;
  logic                                       bvalid_r;
  logic [                    1:0]             bresp_r;

  // read channel
  logic                                       rd_ready_r;
  logic                                       rd_ready_nxt;
  logic                                       rd_fire;
  logic [AXIL_ADDR_W-1:INDEX_LSB]             rd_addr_r;
  logic                                       rd_page0;
  logic [           REGION_W-1:0]             rd_region;
  logic [            INDEX_W-1:0]             rd_index;
  logic [             DATA_W-1:0]             read_value;
  logic [           STAT_NUM-1:0]             stat_lo_read;
  logic                                       rvalid_r;
  logic [             DATA_W-1:0]             rdata_r;

  // command
  cmd_t                                       cmd_r;
  logic [             DATA_W-1:0]             cmd_word;
  logic [             DATA_W-1:0]             cmd_merged;
  cmd_t                                       cmd_new;
  logic                                       unused_cmd_bits;
  logic                                       cmd_write;
  logic                                       cmd_valid;
  logic                                       cmd_accept;
  logic                                       cmd_refuse;
  logic [         TBL_SIZE_W-1:0]             table_size;
  logic                                       busy_r;
  logic                                       tok_req_r;
  logic [         CMD_DATA_W-1:0]             hold_r;
  logic                                       unit_done;
  logic [         CMD_DATA_W-1:0]             unit_rdata;
  logic                                       unit_done_r;
  logic                                       tok_exit_r;
  logic                                       cmd_done;

  // buffers
  logic [     CMD_DATA_WORDS-1:0][DATA_W-1:0] data_r;
  logic [     CMD_DATA_WORDS-1:0][DATA_W-1:0] rbuf_r;

  // statistics
  logic                                       stats_clear;
  logic [           STAT_NUM-1:0][ INC_W-1:0] stat_inc;
  logic [           STAT_NUM-1:0][STAT_W-1:0] stat_nxt;
  logic [           STAT_NUM-1:0][STAT_W-1:0] stat_r;
  logic [           STAT_NUM-1:0][DATA_W-1:0] stat_hi_r;

  // interrupts
  logic [            IRQ_NUM-1:0]             irq_event;
  logic [            IRQ_NUM-1:0]             irq_clear;
  logic [            IRQ_NUM-1:0]             irq_status_nxt;
  logic [            IRQ_NUM-1:0]             irq_status_r;
  logic [            IRQ_NUM-1:0]             irq_enable_nxt;
  logic [            IRQ_NUM-1:0]             irq_enable_r;
  logic                                       irq_r;

  function automatic logic [DATA_W-1:0] merge_strb(
      logic [DATA_W-1:0] old_value, logic [DATA_W-1:0] new_value, logic [STRB_W-1:0] strb);
    logic [DATA_W-1:0] result;
    for (int lane = 0; lane < STRB_W; lane++) begin
      result[lane*8+:8] = strb[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

  // write handshake
  // Ready is raised one cycle after both AW and W are seen, and the request is
  // captured in that cycle. AXI holds the payload stable until the handshake,
  // so the captured copy is what is written.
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
        bresp_r  <= cmd_refuse ? RESP_SLVERR : RESP_OKAY;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_ready_nxt) begin
      wr_addr_r <= i_axil_awaddr[AXIL_ADDR_W-1:INDEX_LSB];
      wr_data_r <= i_axil_wdata;
      wr_strb_r <= i_axil_wstrb;
    end
  end

  assign wr_page0  = wr_addr_r[AXIL_ADDR_W-1:PAGE_LSB] == '0;
  assign wr_region = wr_addr_r[REGION_LSB+:REGION_W];
  assign wr_index  = wr_addr_r[INDEX_LSB+:INDEX_W];
  assign wr_ctrl   = wr_fire && wr_page0 && (wr_region == REGION_CTRL);

  // byte enables as a bit mask
  always_comb begin
    for (int lane = 0; lane < STRB_W; lane++) begin
      wr_bits[lane*8+:8] = {8{wr_strb_r[lane]}};
    end
  end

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
      rd_addr_r <= i_axil_araddr[AXIL_ADDR_W-1:INDEX_LSB];
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) begin
      rdata_r <= read_value;
    end
  end

  assign rd_page0  = rd_addr_r[AXIL_ADDR_W-1:PAGE_LSB] == '0;
  assign rd_region = rd_addr_r[REGION_LSB+:REGION_W];
  assign rd_index  = rd_addr_r[INDEX_LSB+:INDEX_W];

  // read mux, state before this cycle's writes
  always_comb begin
    read_value   = '0;
    stat_lo_read = '0;
    if (rd_page0) begin
      unique case (rd_region)
        REGION_CTRL: begin
          unique case (rd_index)
            WORD_ID:         read_value = ID_VALUE;
            WORD_VERSION:    read_value = VERSION_VALUE;
            WORD_STATUS:     read_value[STATUS_BUSY] = busy_r;
            WORD_CMD:        read_value = cmd_word;
            WORD_IRQ_STATUS: read_value = DATA_W'(irq_status_r);
            WORD_IRQ_ENABLE: read_value = DATA_W'(irq_enable_r);
            default:         read_value = '0;
          endcase
        end
        REGION_DATA: begin
          for (int word = 0; word < CMD_DATA_WORDS; word++) begin
            if (rd_index == INDEX_W'(word)) begin
              read_value = data_r[word];
            end
          end
        end
        REGION_RDATA: begin
          for (int word = 0; word < CMD_DATA_WORDS; word++) begin
            if (rd_index == INDEX_W'(word)) begin
              read_value = rbuf_r[word];
            end
          end
        end
        REGION_STAT: begin
          for (int stat = 0; stat < STAT_NUM; stat++) begin
            if (rd_index[INDEX_W-1:1] == STAT_IDX_W'(stat)) begin
              read_value = rd_index[0] ? stat_hi_r[stat] : stat_r[stat][DATA_W-1:0];
              stat_lo_read[stat] = !rd_index[0];
            end
          end
        end
        default: read_value = '0;
      endcase
    end
  end

  // command register and checks
  assign cmd_word = (DATA_W'(cmd_r.table_id) << CMD_TABLE_LSB) |
                    (DATA_W'(cmd_r.op) << CMD_OP_LSB) |
                    (DATA_W'(cmd_r.addr) << CMD_ADDR_LSB);
  assign cmd_merged = merge_strb(cmd_word, wr_data_r, wr_strb_r);
  assign unused_cmd_bits = ^{
    cmd_merged[DATA_W-1:CMD_ADDR_LSB+TBL_ADDR_W], cmd_merged[CMD_ADDR_LSB-1:CMD_OP_LSB+2]
  };
  assign cmd_new = '{
          table_id: table_e'(cmd_merged[CMD_TABLE_LSB+:4]),
          op: op_e'(cmd_merged[CMD_OP_LSB+:2]),
          addr: cmd_merged[CMD_ADDR_LSB+:TBL_ADDR_W]
      };

  always_comb begin
    unique case (cmd_new.table_id)
      TBL_START:   table_size = TBL_SIZE_W'(1);
      TBL_JUMP:    table_size = TBL_SIZE_W'(JT_MAX);
      TBL_UCODE:   table_size = TBL_SIZE_W'(UC_MAX);
      TBL_CRIT:    table_size = TBL_SIZE_W'(CRIT_MAX);
      TBL_RULE:    table_size = TBL_SIZE_W'(RULE_MAX);
      TBL_ACTION:  table_size = TBL_SIZE_W'(RULE_MAX);
      TBL_DEFAULT: table_size = TBL_SIZE_W'(1);
      TBL_COUNTER: table_size = TBL_SIZE_W'(RULE_MAX);
      default:     table_size = '0;
    endcase
  end

  // Op 3 is not defined and is refused like the other malformed commands.
  assign cmd_valid = !busy_r && ({1'b0, cmd_new.addr} < table_size) &&
                     ((cmd_new.op == OP_READ) || (cmd_new.op == OP_WRITE) ||
                      ((cmd_new.op == OP_READ_CLEAR) && (cmd_new.table_id == TBL_COUNTER)));
  assign cmd_write = wr_ctrl && (wr_index == WORD_CMD);
  assign cmd_accept = cmd_write && cmd_valid;
  assign cmd_refuse = cmd_write && !cmd_valid;

  // completion from the owning unit
  always_comb begin
    unit_done  = 1'b0;
    unit_rdata = '0;
    unique case (cmd_r.table_id)
      TBL_START, TBL_JUMP, TBL_UCODE: begin
        unit_done  = i_ptb_done;
        unit_rdata = CMD_DATA_W'(i_ptb_rdata);
      end
      TBL_CRIT: begin
        unit_done  = i_crt_done;
        unit_rdata = CMD_DATA_W'(i_crt_rdata);
      end
      TBL_RULE: begin
        unit_done  = i_rul_done;
        unit_rdata = CMD_DATA_W'(i_rul_rdata);
      end
      TBL_ACTION, TBL_COUNTER: begin
        unit_done  = i_act_done;
        unit_rdata = CMD_DATA_W'(i_act_rdata);
      end
      TBL_DEFAULT: begin
        unit_done  = i_out_done;
        unit_rdata = CMD_DATA_W'(i_out_rdata);
      end
      default: begin
        unit_done  = 1'b0;
        unit_rdata = '0;
      end
    endcase
  end

  // A unit can report before the token has left the lanes. BUSY stays set
  // until both have happened, so that no later token shares the lanes with
  // this one while every unit still decodes it from o_cmd.
  assign cmd_done = busy_r && (unit_done || unit_done_r) && (i_tok_exit || tok_exit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r       <= '{table_id: TBL_START, op: OP_READ, addr: '0};
      busy_r      <= 1'b0;
      tok_req_r   <= 1'b0;
      unit_done_r <= 1'b0;
      tok_exit_r  <= 1'b0;
    end else begin
      if (cmd_accept || cmd_done) begin
        unit_done_r <= 1'b0;
        tok_exit_r  <= 1'b0;
      end else if (busy_r) begin
        unit_done_r <= unit_done_r || unit_done;
        tok_exit_r  <= tok_exit_r || i_tok_exit;
      end
      if (cmd_accept) begin
        cmd_r <= cmd_new;
      end
      if (cmd_accept) begin
        busy_r <= 1'b1;
      end else if (cmd_done) begin
        busy_r <= 1'b0;
      end
      tok_req_r <= cmd_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_accept) begin
      hold_r <= data_r;
    end
  end

  // data and read buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
    end else begin
      for (int word = 0; word < CMD_DATA_WORDS; word++) begin
        if (wr_fire && wr_page0 && (wr_region == REGION_DATA) && (wr_index == INDEX_W'(word))) begin
          data_r[word] <= merge_strb(data_r[word], wr_data_r, wr_strb_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbuf_r <= '0;
    end else if (busy_r && unit_done && (cmd_r.op != OP_WRITE)) begin
      rbuf_r <= unit_rdata;
    end
  end

  // statistics
  assign stats_clear = wr_ctrl && (wr_index == WORD_CTRL) &&
                       wr_strb_r[CTRL_STATS_CLEAR/8] && wr_data_r[CTRL_STATS_CLEAR];

  always_comb begin
    stat_inc                    = '0;
    stat_inc[STAT_FRAMES_IN]    = INC_W'(i_ing_ev.frames_in);
    stat_inc[STAT_DESC_OUT]     = INC_W'(i_out_ev.desc_out);
    stat_inc[STAT_CLASSIFIED]   = INC_W'(i_out_ev.classified);
    stat_inc[STAT_NO_RULE]      = INC_W'(i_out_ev.no_rule);
    stat_inc[STAT_BYPASS_QFULL] = INC_W'(i_ing_ev.bypass_qfull);
    stat_inc[STAT_BYPASS_AGE]   = INC_W'(i_ing_ev.bypass_age);
    stat_inc[STAT_DEMOTED]      = INC_W'(i_out_ev.demoted);
    stat_inc[STAT_LOST]         = INC_W'(i_out_ev.lost);
    stat_inc[STAT_EXC_OVERRUN]  = INC_W'(i_out_ev.exc_overrun);
    stat_inc[STAT_EXC_TRUNC]    = INC_W'(i_out_ev.exc_trunc);
    stat_inc[STAT_EXC_ZERO]     = INC_W'(i_out_ev.exc_zero);
    stat_inc[STAT_EXC_LAYERS]   = INC_W'(i_out_ev.exc_layers);
    stat_inc[STAT_DISCARD]      = INC_W'(i_ing_ev.discard);
    stat_inc[STAT_MAC_ERR]      = INC_W'(i_out_ev.mac_err);
    stat_inc[STAT_OVERSIZE]     = INC_W'(i_out_ev.oversize);
  end

  // clear first, then count this cycle's events
  always_comb begin
    for (int stat = 0; stat < STAT_NUM; stat++) begin
      stat_nxt[stat] = (stats_clear ? '0 : stat_r[stat]) + STAT_W'(stat_inc[stat]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r    <= '0;
      stat_hi_r <= '0;
    end else begin
      stat_r <= stat_nxt;
      for (int stat = 0; stat < STAT_NUM; stat++) begin
        if (rd_fire && stat_lo_read[stat]) begin
          stat_hi_r[stat] <= stat_r[stat][STAT_W-1:DATA_W];
        end
      end
    end
  end

  // interrupts
  always_comb begin
    irq_event                  = '0;
    irq_event[IRQ_CMD_DONE]    = cmd_done;
    irq_event[IRQ_CMD_REFUSED] = cmd_refuse;
    irq_event[IRQ_LOST]        = |i_out_ev.lost;
    irq_event[IRQ_DEMOTED]     = |i_out_ev.demoted;
    irq_event[IRQ_BYPASS]      = |{i_ing_ev.bypass_qfull, i_ing_ev.bypass_age};
    irq_event[IRQ_DISCARD]     = |i_ing_ev.discard;
    irq_event[IRQ_BUS_ERROR]   = i_ing_ev.bus_error;
  end

  assign irq_clear = (wr_ctrl && (wr_index == WORD_IRQ_STATUS)) ?
                     IRQ_NUM'(wr_data_r & wr_bits) : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  always_comb begin
    irq_enable_nxt = irq_enable_r;
    if (wr_ctrl && (wr_index == WORD_IRQ_ENABLE)) begin
      irq_enable_nxt = IRQ_NUM'(merge_strb(DATA_W'(irq_enable_r), wr_data_r, wr_strb_r));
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
  // Handshake outputs and the interrupt are also gated by the reset input,
  // so that they are low in the first cycle of a reset, before the
  // synchronous reset has reached the flops.
  assign o_axil_awready = wr_ready_r && i_rst_n;
  assign o_axil_wready  = wr_ready_r && i_rst_n;
  assign o_axil_bvalid  = bvalid_r && i_rst_n;
  assign o_axil_bresp   = bresp_r;
  assign o_axil_arready = rd_ready_r && i_rst_n;
  assign o_axil_rvalid  = rvalid_r && i_rst_n;
  assign o_axil_rdata   = rdata_r;
  assign o_axil_rresp   = RESP_OKAY;
  assign o_cmd          = cmd_r;
  assign o_cmd_data     = hold_r;
  assign o_tok_req      = tok_req_r;
  assign o_irq          = irq_r && i_rst_n;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // axi4-lite master holds its requests
  a_aw_stable :
  assert property (i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(i_axil_awaddr));

  a_w_stable :
  assert property (i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(i_axil_wdata));

  a_wstrb_stable :
  assert property (i_axil_wvalid && !o_axil_wready |=> $stable(i_axil_wstrb));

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

  // command in flight
  a_tok_req :
  assert property (cmd_accept |=> o_tok_req && busy_r);

  a_tok_pulse :
  assert property (o_tok_req |=> !o_tok_req);

  a_cmd_stable :
  assert property (busy_r && !cmd_done |=> $stable(o_cmd) && $stable(o_cmd_data));

  a_done_busy :
  assert property ((i_ptb_done || i_crt_done || i_rul_done || i_act_done || i_out_done) |->
                   busy_r && unit_done && !unit_done_r);

  a_tok_exit_busy :
  assert property (i_tok_exit |-> busy_r && !tok_exit_r);

  a_done_one :
  assert property ($onehot0({i_ptb_done, i_crt_done, i_rul_done, i_act_done, i_out_done}));

  a_done_after_tok :
  assert property (cmd_done |-> !o_tok_req);
`endif
  // pragma translate_on

endmodule
