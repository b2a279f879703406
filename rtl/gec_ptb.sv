module gec_ptb
  import gec_pkg::*;
#(
    parameter int STAGE_NUM = STAGE_MAX,
    parameter int JT_NUM = JT_MAX,
    parameter int UC_NUM = UC_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // token position
    input lane_in_t [LANE_NUM-1:0] i_lane_in,

    // read ports
    input  uc_idx_t [LANE_NUM-1:0][STAGE_NUM-1:0]               i_uc_idx,
    output ucode_t  [LANE_NUM-1:0][STAGE_NUM-1:0]               o_uc_word,
    input  logic    [LANE_NUM-1:0][STAGE_NUM-1:0][JT_KEY_W-1:0] i_jt_key,
    output logic    [LANE_NUM-1:0][STAGE_NUM-1:0]               o_jt_hit,
    output uc_idx_t [LANE_NUM-1:0][STAGE_NUM-1:0]               o_jt_next,
    output uc_idx_t [LANE_NUM-1:0]                              o_start_idx,

    // table commands
    input  cmd_t                  i_cmd,
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    output logic                  o_cmd_done,
    output logic [   UCODE_W-1:0] o_cmd_rdata
);

  // The last read point is the jump compare of the last stage. Read point
  // ages count cycles after the token was on i_lane_in.
  localparam int LAST_POINT = 3 * STAGE_NUM - 2;
  localparam int JUMP_BODY_W = JUMP_W - 1;
  localparam int UCODE_BODY_W = UCODE_W - 1;

  // tables
  uc_idx_t                                    start_r;
  logic    [    JT_NUM-1:0]                   jump_valid_r;
  logic    [    JT_NUM-1:0][ JUMP_BODY_W-1:0] jump_body_r;
  logic    [    UC_NUM-1:0]                   ucode_valid_r;
  logic    [    UC_NUM-1:0][UCODE_BODY_W-1:0] ucode_body_r;
  jump_t   [    JT_NUM-1:0]                   jump_entry;
  jump_t   [    JT_MAX-1:0]                   jump_all;
  ucode_t  [    UC_MAX-1:0]                   ucode_entry;

  // pending command
  logic    [LAST_POINT-1:0]                   passed_r;
  table_e                                     pend_table_r;
  op_e                                        pend_op_r;
  logic    [TBL_ADDR_W-1:0]                   pend_addr_r;
  logic                                       pend_fit_r;
  logic    [   UCODE_W-1:0]                   shadow_r;
  jump_t                                      shadow_jump;
  ucode_t                                     shadow_ucode;
  logic                                       pend_write;
  logic    [    JT_NUM-1:0]                   pend_jump_hot;
  logic                                       token_in;
  logic                                       cmd_ours;
  logic                                       commit;
  logic    [LAST_POINT-1:0]                   passed_nxt;
  logic                                       fit_nxt;
  logic                                       unused_cmd_data;

  // shadow selects per read point
  logic                                       start_pass;
  logic    [ STAGE_NUM-1:0]                   ucode_pass;
  logic    [ STAGE_NUM-1:0]                   jump_pass;

  // completion
  logic                                       done_r;
  logic    [   UCODE_W-1:0]                   rdata_r;
  logic    [   UCODE_W-1:0]                   rdata_nxt;
  jump_t                                      jump_stored;
  ucode_t                                     ucode_stored;
  jump_t                                      jump_read;
  ucode_t                                     ucode_read;

  // entry views
  for (genvar e = 0; e < JT_MAX; e++) begin : g_jump_entry
    if (e < JT_NUM) begin : g_built
      assign jump_entry[e] = jump_t'({jump_valid_r[e], jump_body_r[e]});
      assign jump_all[e] = jump_entry[e];
      assign pend_jump_hot[e] = pend_fit_r && (pend_addr_r == TBL_ADDR_W'(e));
    end else begin : g_absent
      assign jump_all[e] = '0;
    end
  end

  for (genvar e = 0; e < UC_MAX; e++) begin : g_ucode_entry
    if (e < UC_NUM) begin : g_built
      assign ucode_entry[e] = ucode_t'({ucode_valid_r[e], ucode_body_r[e]});
    end else begin : g_absent
      assign ucode_entry[e] = '0;
    end
  end

  assign shadow_jump = jump_t'(shadow_r[JUMP_W-1:0]);
  assign shadow_ucode = ucode_t'(shadow_r);

  // token tracking
  assign unused_cmd_data = ^i_cmd_data[CMD_DATA_W-1:UCODE_W];
  assign token_in = i_lane_in[0].tok && !i_lane_in[0].valid;
  assign cmd_ours = ((i_cmd.table_id == TBL_START) || (i_cmd.table_id == TBL_JUMP) ||
                     (i_cmd.table_id == TBL_UCODE)) &&
                    ((i_cmd.op == OP_READ) || (i_cmd.op == OP_WRITE));
  assign commit = passed_r[LAST_POINT-1];
  assign pend_write = (pend_op_r == OP_WRITE);

  always_comb begin
    passed_nxt = passed_r;
    if (commit) begin
      passed_nxt = '0;
    end else if (passed_r[0]) begin
      passed_nxt = LAST_POINT'({passed_r, 1'b1});
    end else if (token_in && cmd_ours) begin
      passed_nxt = LAST_POINT'(1);
    end
  end

  always_comb begin
    case (i_cmd.table_id)
      TBL_JUMP:  fit_nxt = (32'(i_cmd.addr) < JT_NUM);
      TBL_UCODE: fit_nxt = (32'(i_cmd.addr) < UC_NUM);
      default:   fit_nxt = (i_cmd.addr == '0);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      passed_r <= passed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (token_in && cmd_ours && !passed_r[0]) begin
      pend_table_r <= i_cmd.table_id;
      pend_op_r    <= i_cmd.op;
      pend_addr_r  <= i_cmd.addr;
      pend_fit_r   <= fit_nxt;
      shadow_r     <= i_cmd_data[UCODE_W-1:0];
    end
  end

  // read points the token has passed
  assign start_pass = passed_r[0] && pend_write && pend_fit_r && (pend_table_r == TBL_START);

  for (genvar s = 0; s < STAGE_NUM; s++) begin : g_pass
    assign ucode_pass[s] = passed_r[3*s] && pend_write && pend_fit_r && (pend_table_r == TBL_UCODE);
    // no frame meets the last compare point before the commit
    if (3 * s + 1 < LAST_POINT) begin : g_jump
      assign jump_pass[s] = passed_r[3*s+1] && pend_write && (pend_table_r == TBL_JUMP);
    end else begin : g_jump_last
      assign jump_pass[s] = 1'b0;
    end
  end

  // read ports
  for (genvar l = 0; l < LANE_NUM; l++) begin : g_lane
    assign o_start_idx[l] = start_pass ? shadow_r[UC_IDX_W-1:0] : start_r;

    for (genvar s = 0; s < STAGE_NUM; s++) begin : g_stage
      gec_ptb_port #(
          .JT_NUM(JT_NUM)
      ) u_port (
          .i_clk          (i_clk),
          .i_jump_entry   (jump_entry),
          .i_ucode_entry  (ucode_entry),
          .i_shadow_jump  (shadow_jump),
          .i_shadow_ucode (shadow_ucode),
          .i_pend_jump_hot(pend_jump_hot),
          .i_pend_addr    (pend_addr_r),
          .i_ucode_pass   (ucode_pass[s]),
          .i_jump_pass    (jump_pass[s]),
          .i_uc_idx       (i_uc_idx[l][s]),
          .o_uc_word      (o_uc_word[l][s]),
          .i_jt_key       (i_jt_key[l][s]),
          .o_jt_hit       (o_jt_hit[l][s]),
          .o_jt_next      (o_jt_next[l][s])
      );
    end
  end

  // commit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r       <= '0;
      jump_valid_r  <= '0;
      ucode_valid_r <= '0;
    end else if (commit && pend_write && pend_fit_r) begin
      if (pend_table_r == TBL_START) begin
        start_r <= shadow_r[UC_IDX_W-1:0];
      end
      for (int e = 0; e < JT_NUM; e++) begin
        if ((pend_table_r == TBL_JUMP) && (pend_addr_r == TBL_ADDR_W'(e))) begin
          jump_valid_r[e] <= shadow_jump.valid;
        end
      end
      for (int e = 0; e < UC_NUM; e++) begin
        if ((pend_table_r == TBL_UCODE) && (pend_addr_r == TBL_ADDR_W'(e))) begin
          ucode_valid_r[e] <= shadow_ucode.valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit && pend_write && pend_fit_r) begin
      for (int e = 0; e < JT_NUM; e++) begin
        if ((pend_table_r == TBL_JUMP) && (pend_addr_r == TBL_ADDR_W'(e))) begin
          jump_body_r[e] <= shadow_r[JUMP_BODY_W-1:0];
        end
      end
      for (int e = 0; e < UC_NUM; e++) begin
        if ((pend_table_r == TBL_UCODE) && (pend_addr_r == TBL_ADDR_W'(e))) begin
          ucode_body_r[e] <= shadow_r[UCODE_BODY_W-1:0];
        end
      end
    end
  end

  // An address that fits its table is below the entry count, so its low bits
  // index the entry directly and the padding is never read.
  assign jump_stored  = pend_fit_r ? jump_all[pend_addr_r[JT_IDX_W-1:0]] : '0;
  assign ucode_stored = pend_fit_r ? ucode_entry[pend_addr_r[UC_IDX_W-1:0]] : '0;

  // read data, the entry as the next frame sees it
  always_comb begin
    jump_read  = jump_stored;
    ucode_read = ucode_stored;
    if (pend_write && pend_fit_r) begin
      jump_read  = shadow_jump;
      ucode_read = shadow_ucode;
    end

    rdata_nxt = '0;
    case (pend_table_r)
      TBL_START: begin
        rdata_nxt = UCODE_W'((pend_write && pend_fit_r) ? shadow_r[UC_IDX_W-1:0] : start_r);
      end
      TBL_JUMP: begin
        rdata_nxt = jump_read.valid ? UCODE_W'(jump_read) : '0;
      end
      default: begin
        rdata_nxt = ucode_read.valid ? UCODE_W'(ucode_read) : '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      rdata_r <= rdata_nxt;
    end
  end

  assign o_cmd_done  = done_r;
  assign o_cmd_rdata = rdata_r;

`ifndef SYNTHESIS
  // token protocol
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lane_in[0].tok && !i_lane_in[0].valid) == (i_lane_in[1].tok && !i_lane_in[1].valid))
  else $error("gec_ptb: token not in both lanes");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_in && cmd_ours |-> !passed_r[0])
  else $error("gec_ptb: table token while another is pending");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r[0] |-> (i_cmd.table_id == pend_table_r) && (i_cmd.op == pend_op_r) &&
      (i_cmd.addr == pend_addr_r))
  else $error("gec_ptb: command changed before completion");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((passed_r & (passed_r + 1'b1)) == '0))
  else $error("gec_ptb: token position is not a thermometer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |=> !o_cmd_done)
  else $error("gec_ptb: completion longer than one cycle");
`endif

endmodule
