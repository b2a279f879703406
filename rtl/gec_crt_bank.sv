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
  logic [ENTRY_NUM-1:0]                valid;
  logic [ENTRY_NUM-1:0][   CONT_W-1:0] value;
  logic [ENTRY_NUM-1:0][   CONT_W-1:0] mask;

  // compare pipeline, built entries only
  logic [ LANE_NUM-1:0][ENTRY_NUM-1:0] match_nxt;
  logic [ LANE_NUM-1:0][ENTRY_NUM-1:0] match_r;
  logic [ LANE_NUM-1:0]                cont_valid_r;
  logic [ LANE_NUM-1:0]                qualify;
  logic [ LANE_NUM-1:0][ENTRY_NUM-1:0] crit_nxt;
  logic [ LANE_NUM-1:0][ENTRY_NUM-1:0] crit_r;

  gec_tcam_store #(
      .ENTRY_MAX(CRIT_PER_BANK_MAX),
      .ENTRY_NUM(ENTRY_NUM),
      .WIDTH    (CONT_W)
  ) u_store (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_write (i_write),
      .i_entry (i_entry),
      .i_wvalid(i_wdata.valid),
      .i_wvalue(i_wdata.value),
      .i_wmask (i_wdata.mask),
      .o_rvalid(o_rdata.valid),
      .o_rvalue(o_rdata.value),
      .o_rmask (o_rdata.mask),
      .o_valid (valid),
      .o_value (value),
      .o_mask  (mask)
  );

  // compare cycle
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      for (int entry = 0; entry < ENTRY_NUM; entry++) begin
        match_nxt[lane][entry] =
            valid[entry] && (((i_cont[lane] ^ value[entry]) & mask[entry]) == '0);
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
      crit_nxt[lane] = match_r[lane] & {ENTRY_NUM{qualify[lane]}};
    end
  end

  always_ff @(posedge i_clk) begin
    crit_r <= crit_nxt;
  end

  // unbuilt entries of a reduced build have no register and read zero
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      o_crit[lane] = CRIT_PER_BANK_MAX'(crit_r[lane]);
    end
  end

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
