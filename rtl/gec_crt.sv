module gec_crt
  import gec_pkg::*;
#(
    parameter int CRIT_PER_BANK = CRIT_PER_BANK_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane input
    input lane_meta_t [LANE_NUM-1:0]                           i_meta,
    input logic       [LANE_NUM-1:0][CONT_NUM-1:0][CONT_W-1:0] i_cont,
    input logic       [LANE_NUM-1:0][CONT_NUM-1:0]             i_cont_valid,

    // lane output
    output lane_meta_t [LANE_NUM-1:0]               o_meta,
    output logic       [LANE_NUM-1:0][CRIT_MAX-1:0] o_crit,

    // table commands
    input  cmd_t                  i_cmd,
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    output logic                  o_cmd_done,
    output logic [    CRIT_W-1:0] o_cmd_rdata
);

  localparam int BANK_IDX_W = CONT_IDX_W;
  localparam int ENTRY_IDX_W = $clog2(CRIT_PER_BANK_MAX);

  // command decode
  logic                                                              tok;
  logic                                                              cmd_hit;
  logic                                                              cmd_write;
  logic       [ BANK_IDX_W-1:0]                                      cmd_bank;
  logic       [ENTRY_IDX_W-1:0]                                      cmd_entry;
  logic                                                              cmd_in_range;
  crit_t                                                             cmd_wdata;
  logic       [   CONT_NUM-1:0]                                      bank_write;
  crit_t      [   CONT_NUM-1:0]                                      bank_rdata;
  crit_t                                                             read_entry;
  logic                                                              done_r;
  crit_t                                                             rdata_r;
  logic                                                              unused_cmd_data;

  // lane pipeline
  lane_meta_t [   LANE_NUM-1:0]                                      meta_r;
  lane_meta_t [   LANE_NUM-1:0]                                      out_meta_r;
  logic       [   LANE_NUM-1:0]                                      frame_valid;
  logic       [   CONT_NUM-1:0][LANE_NUM-1:0][           CONT_W-1:0] bank_cont;
  logic       [   CONT_NUM-1:0][LANE_NUM-1:0]                        bank_cont_valid;
  logic       [   CONT_NUM-1:0][LANE_NUM-1:0][CRIT_PER_BANK_MAX-1:0] bank_crit;

  // token at the compare cycle
  assign tok = i_meta[0].tok;
  assign cmd_hit = tok && (i_cmd.table_id == TBL_CRIT);
  assign cmd_write = cmd_hit && (i_cmd.op == OP_WRITE);
  assign cmd_bank = i_cmd.addr[ENTRY_IDX_W+:BANK_IDX_W];
  assign cmd_entry = i_cmd.addr[ENTRY_IDX_W-1:0];
  assign cmd_in_range = i_cmd.addr < TBL_ADDR_W'(CRIT_MAX);
  assign cmd_wdata = i_cmd_data[CRIT_W-1:0];
  assign unused_cmd_data = ^i_cmd_data[CMD_DATA_W-1:CRIT_W];

  // table write
  always_comb begin
    for (int bank = 0; bank < CONT_NUM; bank++) begin
      bank_write[bank] = cmd_write && cmd_in_range && (cmd_bank == BANK_IDX_W'(bank));
    end
  end

  // table read
  assign read_entry = cmd_in_range ? bank_rdata[cmd_bank] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= cmd_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_hit) begin
      rdata_r <= read_entry;
    end
  end

  // criteria banks, one per container
  always_comb begin
    for (int bank = 0; bank < CONT_NUM; bank++) begin
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        bank_cont[bank][lane] = i_cont[lane][bank];
        bank_cont_valid[bank][lane] = i_cont_valid[lane][bank];
      end
    end
  end

  for (genvar bank = 0; bank < CONT_NUM; bank++) begin : g_bank
    gec_crt_bank #(
        .ENTRY_NUM(CRIT_PER_BANK)
    ) u_bank (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_write      (bank_write[bank]),
        .i_entry      (cmd_entry),
        .i_wdata      (cmd_wdata),
        .o_rdata      (bank_rdata[bank]),
        .i_cont       (bank_cont[bank]),
        .i_cont_valid (bank_cont_valid[bank]),
        .i_frame_valid(frame_valid),
        .o_crit       (bank_crit[bank])
    );
  end

  // meta pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r     <= '0;
      out_meta_r <= '0;
    end else begin
      meta_r     <= i_meta;
      out_meta_r <= meta_r;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      frame_valid[lane] = meta_r[lane].valid;
      for (int bank = 0; bank < CONT_NUM; bank++) begin
        o_crit[lane][bank*CRIT_PER_BANK_MAX+:CRIT_PER_BANK_MAX] = bank_crit[bank][lane];
      end
    end
  end

  assign o_meta      = out_meta_r;
  assign o_cmd_done  = done_r;
  assign o_cmd_rdata = rdata_r;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (CRIT_PER_BANK < 1 || CRIT_PER_BANK > CRIT_PER_BANK_MAX) begin : g_param_check
    $error("gec_crt: CRIT_PER_BANK out of range");
  end

  a_tok_lanes :
  assert property (i_meta[0].tok == i_meta[LANE_NUM-1].tok);

  a_tok_alone :
  assert property (i_meta[0].tok |-> !i_meta[0].valid && !i_meta[LANE_NUM-1].valid);

  a_cmd_addr :
  assert property (cmd_hit |-> i_cmd.addr < TBL_ADDR_W'(CRIT_MAX));

  a_cmd_op :
  assert property (cmd_hit |-> i_cmd.op != OP_READ_CLEAR);

  a_done_pulse :
  assert property (o_cmd_done |=> !o_cmd_done);
`endif
  // pragma translate_on

endmodule
