module gec_crt_bank
  import gec_pkg::*;
#(
    parameter  int ENTRY_NUM   = CRIT_PER_BANK_MAX,
    localparam int ENTRY_IDX_W = $clog2(CRIT_PER_BANK_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // table access
    input  logic                    i_write,
    input  logic  [ENTRY_IDX_W-1:0] i_entry,
    input  crit_t                   i_wdata,
    output crit_t                   o_rdata,

    // compare ports
    input  logic [LANE_NUM-1:0][           CONT_W-1:0] i_cont,
    input  logic [LANE_NUM-1:0]                        i_cont_valid,
    input  logic [LANE_NUM-1:0]                        i_frame_valid,
    output logic [LANE_NUM-1:0][CRIT_PER_BANK_MAX-1:0] o_crit
);

  // criteria storage
  logic [        ENTRY_NUM-1:0][           CONT_W-1:0] value_r;
  logic [        ENTRY_NUM-1:0][           CONT_W-1:0] mask_r;
  logic [        ENTRY_NUM-1:0]                        valid_r;

  // indexed read
  logic [CRIT_PER_BANK_MAX-1:0]                        valid_all;
  logic [CRIT_PER_BANK_MAX-1:0][           CONT_W-1:0] mask_all;
  logic [CRIT_PER_BANK_MAX-1:0][           CONT_W-1:0] value_all;

  // compare pipeline
  logic [         LANE_NUM-1:0][CRIT_PER_BANK_MAX-1:0] match_nxt;
  logic [         LANE_NUM-1:0][CRIT_PER_BANK_MAX-1:0] match_r;
  logic [         LANE_NUM-1:0]                        cont_valid_r;
  logic [         LANE_NUM-1:0]                        qualify;
  logic [         LANE_NUM-1:0][CRIT_PER_BANK_MAX-1:0] crit_nxt;
  logic [         LANE_NUM-1:0][CRIT_PER_BANK_MAX-1:0] crit_r;

  // table write
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRY_NUM; entry++) begin
      if (i_write && (i_entry == ENTRY_IDX_W'(entry))) begin
        value_r[entry] <= i_wdata.value;
        mask_r[entry]  <= i_wdata.mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int entry = 0; entry < ENTRY_NUM; entry++) begin
        if (i_write && (i_entry == ENTRY_IDX_W'(entry))) begin
          valid_r[entry] <= i_wdata.valid;
        end
      end
    end
  end

  // table read
  assign valid_all = CRIT_PER_BANK_MAX'(valid_r);
  assign mask_all = (CRIT_PER_BANK_MAX * CONT_W)'(mask_r);
  assign value_all = (CRIT_PER_BANK_MAX * CONT_W)'(value_r);
  assign o_rdata = valid_all[i_entry] ?
      '{valid: 1'b1, mask: mask_all[i_entry], value: value_all[i_entry]}
      : '0;

  // compare cycle
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_cmp_lane
    for (genvar entry = 0; entry < CRIT_PER_BANK_MAX; entry++) begin : g_cmp_entry
      if (entry < ENTRY_NUM) begin : g_built
        assign match_nxt[lane][entry] =
            valid_r[entry] && (((i_cont[lane] ^ value_r[entry]) & mask_r[entry]) == '0);
      end else begin : g_absent
        assign match_nxt[lane][entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    match_r      <= match_nxt;
    cont_valid_r <= i_cont_valid;
  end

  // container valid and output register
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      qualify[lane]  = cont_valid_r[lane] && i_frame_valid[lane];
      crit_nxt[lane] = match_r[lane] & {CRIT_PER_BANK_MAX{qualify[lane]}};
    end
  end

  always_ff @(posedge i_clk) begin
    crit_r <= crit_nxt;
  end

  assign o_crit = crit_r;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (ENTRY_NUM < 1 || ENTRY_NUM > CRIT_PER_BANK_MAX) begin : g_param_check
    $error("gec_crt_bank: ENTRY_NUM out of range");
  end

  if (ENTRY_NUM < CRIT_PER_BANK_MAX) begin : g_absent_assert
    for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane
      a_crit_built :
      assert property (o_crit[lane][CRIT_PER_BANK_MAX-1:ENTRY_NUM] == '0);
    end
  end
`endif
  // pragma translate_on

endmodule
