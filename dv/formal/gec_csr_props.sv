module gec_csr_props
  import gec_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_axil_awvalid,
    input logic                   o_axil_awready,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_wvalid,
    input logic                   o_axil_wready,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic                   o_axil_bvalid,
    input logic                   i_axil_bready,
    input logic [            1:0] o_axil_bresp,
    input cmd_t                   o_cmd,
    input logic [ CMD_DATA_W-1:0] o_cmd_data,
    input logic                   o_tok_req,
    input logic                   i_ptb_done,
    input logic                   i_crt_done,
    input logic                   i_rul_done,
    input logic                   i_act_done,
    input logic                   i_out_done,
    input logic                   i_tok_exit
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // command register word address, page 0, control region, word 4
  localparam logic [AXIL_ADDR_W-1:2] CMD_WORD = 10'h004;

  logic                  cmd_write;
  logic                  cmd_write_r;
  logic                  busy_write_r;
  logic                  owner_done;
  logic                  other_done;
  logic                  inflight;
  logic                  inflight_r;
  logic                  done_seen_r;
  logic                  exit_seen_r;
  logic                  complete;
  logic                  accepted;
  logic                  refused;
  cmd_t                  cmd_prev_r;
  logic [CMD_DATA_W-1:0] data_prev_r;
  cmd_t                  cmd_held_r;
  logic [CMD_DATA_W-1:0] data_held_r;
  logic                  held_ok;
  logic                  unchanged;

  assign cmd_write = i_axil_awvalid && o_axil_awready && i_axil_wvalid && o_axil_wready
      && i_axil_awaddr[AXIL_ADDR_W-1:2] == CMD_WORD;

  // done of the unit that owns the table
  always_comb begin
    unique case (o_cmd.table_id)
      TBL_START, TBL_JUMP, TBL_UCODE: owner_done = i_ptb_done;
      TBL_CRIT:                       owner_done = i_crt_done;
      TBL_RULE:                       owner_done = i_rul_done;
      TBL_ACTION, TBL_COUNTER:        owner_done = i_act_done;
      TBL_DEFAULT:                    owner_done = i_out_done;
      default:                        owner_done = 1'b0;
    endcase
    other_done = (i_ptb_done || i_crt_done || i_rul_done || i_act_done || i_out_done)
        && !owner_done;
  end

  // command in flight from its token request to done and token exit
  assign inflight  = inflight_r || o_tok_req;
  assign complete  = inflight_r && (done_seen_r || owner_done) && (exit_seen_r || i_tok_exit);
  assign accepted  = cmd_write_r && o_axil_bvalid && o_axil_bresp == RESP_OKAY;
  assign refused   = cmd_write_r && o_axil_bvalid && o_axil_bresp == RESP_SLVERR;
  assign held_ok   = o_cmd == cmd_held_r && o_cmd_data == data_held_r;
  assign unchanged = !o_tok_req && o_cmd == cmd_prev_r && o_cmd_data == data_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_write_r  <= 1'b0;
      busy_write_r <= 1'b0;
      inflight_r   <= 1'b0;
      done_seen_r  <= 1'b0;
      exit_seen_r  <= 1'b0;
    end else begin
      cmd_write_r  <= cmd_write;
      busy_write_r <= cmd_write && inflight;
      if (o_tok_req) begin
        inflight_r  <= 1'b1;
        done_seen_r <= 1'b0;
        exit_seen_r <= 1'b0;
      end else if (complete) begin
        inflight_r <= 1'b0;
      end else if (inflight_r) begin
        done_seen_r <= done_seen_r || owner_done;
        exit_seen_r <= exit_seen_r || i_tok_exit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cmd_prev_r  <= o_cmd;
    data_prev_r <= o_cmd_data;
    if (o_tok_req) begin
      cmd_held_r  <= o_cmd;
      data_held_r <= o_cmd_data;
    end
  end

`ifdef FORMAL
  // reset in the first cycle
  logic                   started_r = 1'b0;
  logic                   aw_hold_r;
  logic                   w_hold_r;
  logic [AXIL_ADDR_W-1:0] awaddr_r;
  logic [AXIL_DATA_W-1:0] wdata_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    aw_hold_r <= i_rst_n && i_axil_awvalid && !o_axil_awready;
    w_hold_r  <= i_rst_n && i_axil_wvalid && !o_axil_wready;
    awaddr_r  <= i_axil_awaddr;
    wdata_r   <= i_axil_wdata;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // the host holds a request until it is taken
  m_aw_hold :
  assume property (@(posedge i_clk) !i_rst_n || !aw_hold_r
      || (i_axil_awvalid && i_axil_awaddr == awaddr_r));

  m_w_hold :
  assume property (@(posedge i_clk) !i_rst_n || !w_hold_r
      || (i_axil_wvalid && i_axil_wdata == wdata_r));

  // units report once per token, and only the owner
  m_done_owner :
  assume property (@(posedge i_clk) !i_rst_n || (!other_done
      && (!owner_done || (inflight_r && !done_seen_r))));

  m_exit_once :
  assume property (@(posedge i_clk) !i_rst_n || !i_tok_exit || (inflight_r && !exit_seen_r));

  // the token request follows exactly the accepted command writes
  f_tok_req :
  assert property (@(posedge i_clk) !i_rst_n || o_tok_req == accepted);

  // one command in flight
  f_one_command :
  assert property (@(posedge i_clk) !i_rst_n || !o_tok_req || !inflight_r);

  f_busy_refused :
  assert property (@(posedge i_clk) !i_rst_n || !busy_write_r || refused);

  // command held until completion
  f_cmd_held :
  assert property (@(posedge i_clk) !i_rst_n || !inflight_r || held_ok);

  // a refused command write changes nothing
  f_refused_unchanged :
  assert property (@(posedge i_clk) !i_rst_n || !refused || unchanged);
`else
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_tok_req :
  assert property (cmd_write |=> o_tok_req == (o_axil_bresp == RESP_OKAY));

  a_tok_req_only :
  assert property (o_tok_req |-> $past(cmd_write));

  a_one_command :
  assert property (o_tok_req |-> !inflight_r);

  a_busy_refused :
  assert property (cmd_write && inflight |=> o_axil_bresp == RESP_SLVERR);

  a_cmd_held :
  assert property (inflight_r |-> $stable(o_cmd) && $stable(o_cmd_data));

  a_refused_unchanged :
  assert property (cmd_write ##1 o_axil_bresp == RESP_SLVERR |-> unchanged);
`endif

endmodule
