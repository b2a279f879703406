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

  // criteria storage
  logic       [   CONT_NUM-1:0][CRIT_PER_BANK-1:0][CONT_W-1:0] value_r;
  logic       [   CONT_NUM-1:0][CRIT_PER_BANK-1:0][CONT_W-1:0] mask_r;
  logic       [   CONT_NUM-1:0][CRIT_PER_BANK-1:0]             valid_r;

  // command decode
  logic                                                        tok;
  logic                                                        cmd_hit;
  logic                                                        cmd_write;
  logic       [ BANK_IDX_W-1:0]                                cmd_bank;
  logic       [ENTRY_IDX_W-1:0]                                cmd_entry;
  logic                                                        cmd_in_range;
  crit_t                                                       cmd_wdata;
  crit_t                                                       read_entry;

  // compare pipeline
  lane_meta_t [   LANE_NUM-1:0]                                meta_r;
  logic       [   LANE_NUM-1:0][     CRIT_MAX-1:0]             match_nxt;
  logic       [   LANE_NUM-1:0][     CRIT_MAX-1:0]             match_r;
  logic       [   LANE_NUM-1:0][     CONT_NUM-1:0]             cont_valid_r;
  lane_meta_t [   LANE_NUM-1:0]                                out_meta_r;
  logic       [   LANE_NUM-1:0][     CRIT_MAX-1:0]             crit_nxt;
  logic       [   LANE_NUM-1:0][     CRIT_MAX-1:0]             crit_r;
  logic                                                        done_r;
  crit_t                                                       rdata_r;
  logic                                                        unused_cmd_data;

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
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < CONT_NUM; bank++) begin
      for (int entry = 0; entry < CRIT_PER_BANK; entry++) begin
        if (cmd_write && cmd_in_range && (cmd_bank == BANK_IDX_W'(bank)) &&
            (cmd_entry == ENTRY_IDX_W'(entry))) begin
          value_r[bank][entry] <= cmd_wdata.value;
          mask_r[bank][entry]  <= cmd_wdata.mask;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int bank = 0; bank < CONT_NUM; bank++) begin
        for (int entry = 0; entry < CRIT_PER_BANK; entry++) begin
          if (cmd_write && cmd_in_range && (cmd_bank == BANK_IDX_W'(bank)) &&
              (cmd_entry == ENTRY_IDX_W'(entry))) begin
            valid_r[bank][entry] <= cmd_wdata.valid;
          end
        end
      end
    end
  end

  // table read
  always_comb begin
    read_entry = '0;
    for (int bank = 0; bank < CONT_NUM; bank++) begin
      for (int entry = 0; entry < CRIT_PER_BANK; entry++) begin
        if (cmd_in_range && (cmd_bank == BANK_IDX_W'(bank)) &&
            (cmd_entry == ENTRY_IDX_W'(entry)) && valid_r[bank][entry]) begin
          read_entry = '{valid: 1'b1, mask: mask_r[bank][entry], value: value_r[bank][entry]};
        end
      end
    end
  end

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

  // compare cycle
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_cmp_lane
    for (genvar bank = 0; bank < CONT_NUM; bank++) begin : g_cmp_bank
      for (genvar entry = 0; entry < CRIT_PER_BANK_MAX; entry++) begin : g_cmp_entry
        if (entry < CRIT_PER_BANK) begin : g_built
          assign match_nxt[lane][bank*CRIT_PER_BANK_MAX+entry] =
              valid_r[bank][entry] &&
              (((i_cont[lane][bank] ^ value_r[bank][entry]) & mask_r[bank][entry]) == '0);
        end else begin : g_absent
          assign match_nxt[lane][bank*CRIT_PER_BANK_MAX+entry] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
    end else begin
      meta_r <= i_meta;
    end
  end

  always_ff @(posedge i_clk) begin
    match_r      <= match_nxt;
    cont_valid_r <= i_cont_valid;
  end

  // container valid and output register
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      for (int bank = 0; bank < CONT_NUM; bank++) begin
        crit_nxt[lane][bank*CRIT_PER_BANK_MAX+:CRIT_PER_BANK_MAX] =
            match_r[lane][bank*CRIT_PER_BANK_MAX+:CRIT_PER_BANK_MAX] &
            {CRIT_PER_BANK_MAX{cont_valid_r[lane][bank] && meta_r[lane].valid}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_meta_r <= '0;
    end else begin
      out_meta_r <= meta_r;
    end
  end

  always_ff @(posedge i_clk) begin
    crit_r <= crit_nxt;
  end

  assign o_meta      = out_meta_r;
  assign o_crit      = crit_r;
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
