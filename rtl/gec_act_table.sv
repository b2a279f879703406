module gec_act_table
  import gec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lanes
    input  lane_meta_t [LANE_NUM-1:0] i_meta,
    input  logic       [LANE_NUM-1:0] i_rule_hit,
    input  rule_idx_t  [LANE_NUM-1:0] i_rule,
    output lane_res_t  [LANE_NUM-1:0] o_res,

    // table commands
    input  cmd_t                  i_cmd,
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    output logic                  o_cmd_done,
    output logic [    ACTION_W:0] o_cmd_rdata
);

  localparam int RULE_NUM = 2 ** RULE_IDX_W;

  // input stage, action read cycle
  lane_meta_t [LANE_NUM-1:0]               read_meta_r;
  logic       [LANE_NUM-1:0]               read_hit_r;
  rule_idx_t  [LANE_NUM-1:0]               read_rule_r;

  // ram data stage
  lane_meta_t [LANE_NUM-1:0]               data_meta_r;
  logic       [LANE_NUM-1:0]               data_hit_r;
  rule_idx_t  [LANE_NUM-1:0]               data_rule_r;
  logic       [LANE_NUM-1:0]               data_entry_valid_r;

  // action stage
  lane_res_t  [LANE_NUM-1:0]               action_res_r;
  lane_res_t  [LANE_NUM-1:0]               action_res_nxt;

  // output stage
  lane_res_t  [LANE_NUM-1:0]               res_r;

  // valid bitmap
  logic       [RULE_NUM-1:0]               entry_valid_r;
  logic       [RULE_NUM-1:0]               entry_valid_nxt;

  // token decode
  logic                                    tok_table;
  logic                                    tok_write;
  logic                                    tok_write_valid;
  rule_idx_t                               tok_addr;
  logic       [ACTION_W-1:0]               tok_wdata;
  logic                                    tok_data_r;
  logic                                    tok_read_data_r;

  logic       [LANE_NUM-1:0]               ram_en;
  logic       [LANE_NUM-1:0]               ram_we;
  rule_idx_t  [LANE_NUM-1:0]               ram_addr;
  logic       [LANE_NUM-1:0][ACTION_W-1:0] ram_rdata;

  logic                                    cmd_done_r;
  logic       [  ACTION_W:0]               cmd_rdata_r;
  logic       [  ACTION_W:0]               cmd_rdata_nxt;

  assign tok_table       = read_meta_r[0].tok && i_cmd.table_id == TBL_ACTION;
  assign tok_write       = tok_table && i_cmd.op == OP_WRITE;
  assign tok_write_valid = i_cmd_data[ACTION_W];
  assign tok_addr        = i_cmd.addr[RULE_IDX_W-1:0];
  assign tok_wdata       = i_cmd_data[ACTION_W-1:0];

  // input stage
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      read_hit_r[lane]  <= i_rule_hit[lane];
      read_rule_r[lane] <= i_rule[lane];
      read_meta_r[lane] <= i_meta[lane];
      if (!i_rst_n) begin
        read_meta_r[lane].valid <= 1'b0;
        read_meta_r[lane].tok   <= 1'b0;
      end
    end
  end

  // action copies
  // Both copies take a write in the token cycle, which carries no frame, so
  // the single port is free.
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_copy
    assign ram_en[lane]   = (read_meta_r[lane].valid && read_hit_r[lane]) || tok_table;
    assign ram_we[lane]   = tok_write && tok_write_valid;
    assign ram_addr[lane] = tok_table ? tok_addr : read_rule_r[lane];

    gec_ram_sp #(
        .DEPTH(RULE_NUM),
        .WIDTH(ACTION_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en[lane]),
        .i_we   (ram_we[lane]),
        .i_addr (ram_addr[lane]),
        .i_wdata(tok_wdata),
        .o_rdata(ram_rdata[lane])
    );
  end

  // valid bitmap
  always_comb begin
    entry_valid_nxt = entry_valid_r;
    if (tok_write) begin
      entry_valid_nxt[tok_addr] = tok_write_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
    end else begin
      entry_valid_r <= entry_valid_nxt;
    end
  end

  // ram data stage
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      data_hit_r[lane]         <= read_hit_r[lane];
      data_rule_r[lane]        <= read_rule_r[lane];
      data_entry_valid_r[lane] <= entry_valid_r[ram_addr[lane]];
      data_meta_r[lane]        <= read_meta_r[lane];
      if (!i_rst_n) begin
        data_meta_r[lane].valid <= 1'b0;
        data_meta_r[lane].tok   <= 1'b0;
      end
    end
  end

  // action stage
  // An entry that was never written holds whatever the ram powered up with,
  // so the action is forced to zero unless it is valid.
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      action_res_nxt[lane].meta = data_meta_r[lane];
      action_res_nxt[lane].rule_hit = data_hit_r[lane];
      action_res_nxt[lane].rule = data_rule_r[lane];
      action_res_nxt[lane].action_valid = data_meta_r[lane].valid && data_hit_r[lane] &&
          data_entry_valid_r[lane];
      action_res_nxt[lane].action       = action_res_nxt[lane].action_valid ?
          action_t'(ram_rdata[lane]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      action_res_r[lane] <= action_res_nxt[lane];
      res_r[lane]        <= action_res_r[lane];
      if (!i_rst_n) begin
        action_res_r[lane].meta.valid <= 1'b0;
        action_res_r[lane].meta.tok   <= 1'b0;
        res_r[lane].meta.valid        <= 1'b0;
        res_r[lane].meta.tok          <= 1'b0;
      end
    end
  end

  assign o_res = res_r;

  // command completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_data_r      <= 1'b0;
      tok_read_data_r <= 1'b0;
    end else begin
      tok_data_r      <= tok_table;
      tok_read_data_r <= tok_table && i_cmd.op == OP_READ;
    end
  end

  assign cmd_rdata_nxt = (tok_read_data_r && data_entry_valid_r[0]) ? {1'b1, ram_rdata[0]} : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_done_r <= 1'b0;
    end else begin
      cmd_done_r <= tok_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_data_r) begin
      cmd_rdata_r <= cmd_rdata_nxt;
    end
  end

  assign o_cmd_done  = cmd_done_r;
  assign o_cmd_rdata = cmd_rdata_r;

  // pragma translate_off
`ifndef SYNTHESIS
  for (genvar lane = 1; lane < LANE_NUM; lane++) begin : g_check
    a_tok_lockstep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_meta[lane].tok == i_meta[0].tok);
  end

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_check_lane
    a_tok_no_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_meta[lane].tok && i_meta[lane].valid));
  end

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_table |=> $stable(
      i_cmd
  ) && $stable(
      i_cmd_data[ACTION_W:0]
  ));
`endif
  // pragma translate_on

endmodule
