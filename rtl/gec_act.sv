module gec_act
  import gec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lanes
    input  lane_meta_t [LANE_NUM-1:0] i_meta,
    input  logic       [LANE_NUM-1:0] i_rule_hit,
    input  rule_idx_t  [LANE_NUM-1:0] i_rule,
    output lane_res_t  [LANE_NUM-1:0] o_res,

    // counter queue pushes
    input logic       [LANE_NUM-1:0][CNT_PUSH_NUM-1:0] i_cnt_valid,
    input cnt_entry_t [LANE_NUM-1:0][CNT_PUSH_NUM-1:0] i_cnt_entry,

    // table commands
    input  cmd_t                  i_cmd,
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    output logic                  o_cmd_done,
    output logic [ COUNTER_W-1:0] o_cmd_rdata
);

  logic                     table_done;
  logic     [   ACTION_W:0] table_rdata;

  counter_t                 cmd_value;
  counter_t [ LANE_NUM-1:0] lane_cmd_value;
  logic     [ LANE_NUM-1:0] tok_done;
  counter_t [ LANE_NUM-1:0] tok_value;

  logic     [ LANE_NUM-1:0] tok_seen_r;
  counter_t [ LANE_NUM-1:0] tok_value_r;
  logic                     tok_all_seen;
  counter_t                 tok_sum;

  logic                     cmd_done_r;
  logic     [COUNTER_W-1:0] cmd_rdata_r;

  // action table
  gec_act_table u_table (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_meta     (i_meta),
      .i_rule_hit (i_rule_hit),
      .i_rule     (i_rule),
      .o_res      (o_res),
      .i_cmd      (i_cmd),
      .i_cmd_data (i_cmd_data),
      .o_cmd_done (table_done),
      .o_cmd_rdata(table_rdata)
  );

  // counter banks
  // A counter write loads lane 0's bank and clears lane 1's, so that the sum
  // read back is the written value.
  assign cmd_value = counter_t'(i_cmd_data[COUNTER_W-1:0]);

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_bank
    if (lane == 0) begin : g_load
      assign lane_cmd_value[lane] = cmd_value;
    end else begin : g_clear
      assign lane_cmd_value[lane] = '0;
    end

    gec_act_cnt u_cnt (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push_valid (i_cnt_valid[lane]),
        .i_push_entry (i_cnt_entry[lane]),
        .i_cmd_op     (i_cmd.op),
        .i_cmd_rule   (i_cmd.addr[RULE_IDX_W-1:0]),
        .i_cmd_packets(lane_cmd_value[lane].packets),
        .i_cmd_bytes  (lane_cmd_value[lane].bytes),
        .o_tok_done   (tok_done[lane]),
        .o_tok_value  (tok_value[lane])
    );
  end

  // counter read, sum of the banks
  assign tok_all_seen = &tok_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_seen_r <= '0;
    end else if (tok_all_seen) begin
      tok_seen_r <= '0;
    end else begin
      tok_seen_r <= tok_seen_r | tok_done;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      if (tok_done[lane]) begin
        tok_value_r[lane] <= tok_value[lane];
      end
    end
  end

  always_comb begin
    tok_sum = '0;
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      tok_sum.packets += tok_value_r[lane].packets;
      tok_sum.bytes += tok_value_r[lane].bytes;
    end
  end

  // completion
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_done_r <= 1'b0;
    end else begin
      cmd_done_r <= table_done || tok_all_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (table_done) begin
      cmd_rdata_r <= COUNTER_W'(table_rdata);
    end else if (tok_all_seen) begin
      cmd_rdata_r <= tok_sum;
    end
  end

  assign o_cmd_done  = cmd_done_r;
  assign o_cmd_rdata = cmd_rdata_r;

  // pragma translate_off
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_check
    a_tok_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_done[lane] |-> !tok_seen_r[lane]);

    for (genvar slot = 0; slot < CNT_PUSH_NUM; slot++) begin : g_slot
      a_tok_counter_cmd :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_cnt_valid[lane][slot] && i_cnt_entry[lane][slot].tok |->
          i_cmd.table_id == TBL_COUNTER);
    end
  end

  a_done_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(table_done && tok_all_seen));
`endif
  // pragma translate_on

endmodule
