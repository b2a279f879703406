`timescale 1ns / 1ps

module gec_gls;
  import gec_pkg::*;

  localparam real CLK_HALF_NS = 1.5;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 32;

  logic                                          clk;
  logic                                          rst_n;
  lane_meta_t [  LANE_NUM-1:0]                   meta;
  logic       [  LANE_NUM-1:0]                   rule_hit;
  rule_idx_t  [  LANE_NUM-1:0]                   rule;
  lane_res_t  [  LANE_NUM-1:0]                   res;
  logic       [  LANE_NUM-1:0][CNT_PUSH_NUM-1:0] cnt_valid;
  cnt_entry_t [  LANE_NUM-1:0][CNT_PUSH_NUM-1:0] cnt_entry;
  cmd_t                                          cmd;
  logic       [CMD_DATA_W-1:0]                   cmd_data;
  logic                                          cmd_done;
  logic       [ COUNTER_W-1:0]                   cmd_rdata;

  lane_meta_t                                    idle_meta;
  lane_res_t                                     lane_res;
  int                                            errors;

  gec_act u_act (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_meta     (meta),
      .i_rule_hit (rule_hit),
      .i_rule     (rule),
      .o_res      (res),
      .i_cnt_valid(cnt_valid),
      .i_cnt_entry(cnt_entry),
      .i_cmd      (cmd),
      .i_cmd_data (cmd_data),
      .o_cmd_done (cmd_done),
      .o_cmd_rdata(cmd_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_NS) clk = ~clk;
  end

  // idle controls, unknown data
  initial begin
    errors          = 0;
    idle_meta       = 'x;
    idle_meta.valid = 1'b0;
    idle_meta.tok   = 1'b0;
    meta            = {LANE_NUM{idle_meta}};
    rule_hit        = '0;
    rule            = 'x;
    cnt_valid       = '0;
    cnt_entry       = 'x;
    cmd             = 'x;
    cmd_data        = 'x;
    rst_n           = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // control outputs after reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(cmd_done)) begin
        $display("%0t: o_cmd_done is unknown", $time);
        errors++;
      end
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        lane_res = res[lane];
        if ($isunknown(
                {lane_res.meta.valid, lane_res.meta.tok, lane_res.rule_hit, lane_res.action_valid}
            )) begin
          $display("%0t: lane %0d valid %b tok %b rule_hit %b action_valid %b", $time, lane,
                   lane_res.meta.valid, lane_res.meta.tok, lane_res.rule_hit,
                   lane_res.action_valid);
          errors++;
        end
      end
    end

    if (errors == 0) begin
      $display("GLS RESET PASS");
    end else begin
      $display("GLS RESET FAIL, %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
