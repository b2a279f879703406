module gec_csr_formal
  import gec_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_axil_awvalid,
    input logic    [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                        i_axil_wvalid,
    input logic    [  AXIL_DATA_W-1:0] i_axil_wdata,
    input logic    [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    input logic                        i_axil_bready,
    input logic                        i_axil_arvalid,
    input logic    [  AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic                        i_axil_rready,
    input logic                        i_ptb_done,
    input logic    [      UCODE_W-1:0] i_ptb_rdata,
    input logic                        i_crt_done,
    input logic    [       CRIT_W-1:0] i_crt_rdata,
    input logic                        i_rul_done,
    input logic    [       RULE_W-1:0] i_rul_rdata,
    input logic                        i_act_done,
    input logic    [    COUNTER_W-1:0] i_act_rdata,
    input logic                        i_out_done,
    input logic    [     ACTION_W-1:0] i_out_rdata,
    input logic                        i_tok_exit,
    input ing_ev_t                     i_ing_ev,
    input out_ev_t                     i_out_ev
);

  logic                   axil_awready;
  logic                   axil_wready;
  logic                   axil_bvalid;
  logic [            1:0] axil_bresp;
  logic                   axil_arready;
  logic                   axil_rvalid;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [            1:0] axil_rresp;
  cmd_t                   cmd;
  logic [ CMD_DATA_W-1:0] cmd_data;
  logic                   tok_req;
  logic                   irq;

  gec_csr u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .i_axil_wstrb(i_axil_wstrb),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr(i_axil_araddr),
      .o_axil_rvalid(axil_rvalid),
      .i_axil_rready(i_axil_rready),
      .o_axil_rdata(axil_rdata),
      .o_axil_rresp(axil_rresp),
      .o_cmd(cmd),
      .o_cmd_data(cmd_data),
      .o_tok_req(tok_req),
      .i_ptb_done(i_ptb_done),
      .i_ptb_rdata(i_ptb_rdata),
      .i_crt_done(i_crt_done),
      .i_crt_rdata(i_crt_rdata),
      .i_rul_done(i_rul_done),
      .i_rul_rdata(i_rul_rdata),
      .i_act_done(i_act_done),
      .i_act_rdata(i_act_rdata),
      .i_out_done(i_out_done),
      .i_out_rdata(i_out_rdata),
      .i_tok_exit(i_tok_exit),
      .i_ing_ev(i_ing_ev),
      .i_out_ev(i_out_ev),
      .o_irq(irq)
  );

  gec_csr_props u_props (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr(i_axil_awaddr),
      .i_axil_wvalid(i_axil_wvalid),
      .o_axil_wready(axil_wready),
      .i_axil_wdata(i_axil_wdata),
      .o_axil_bvalid(axil_bvalid),
      .i_axil_bready(i_axil_bready),
      .o_axil_bresp(axil_bresp),
      .o_cmd(cmd),
      .o_cmd_data(cmd_data),
      .o_tok_req(tok_req),
      .i_ptb_done(i_ptb_done),
      .i_crt_done(i_crt_done),
      .i_rul_done(i_rul_done),
      .i_act_done(i_act_done),
      .i_out_done(i_out_done),
      .i_tok_exit(i_tok_exit)
  );

endmodule
