module gec_tcam_store #(
    parameter  int ENTRY_MAX   = 32,
    parameter  int ENTRY_NUM   = ENTRY_MAX,
    parameter  int WIDTH       = 32,
    localparam int ENTRY_IDX_W = $clog2(ENTRY_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,

    // table access
    input  logic                   i_write,
    input  logic [ENTRY_IDX_W-1:0] i_entry,
    input  logic                   i_wvalid,
    input  logic [      WIDTH-1:0] i_wvalue,
    input  logic [      WIDTH-1:0] i_wmask,
    output logic                   o_rvalid,
    output logic [      WIDTH-1:0] o_rvalue,
    output logic [      WIDTH-1:0] o_rmask,

    // entries for the compare
    output logic [ENTRY_NUM-1:0]            o_valid,
    output logic [ENTRY_NUM-1:0][WIDTH-1:0] o_value,
    output logic [ENTRY_NUM-1:0][WIDTH-1:0] o_mask
);

  // entry storage
  logic [ENTRY_NUM-1:0][WIDTH-1:0] value_r;
  logic [ENTRY_NUM-1:0][WIDTH-1:0] mask_r;
  logic [ENTRY_NUM-1:0]            valid_r;

  // indexed read, unbuilt entries as zero
  logic [ENTRY_MAX-1:0]            valid_all;
  logic [ENTRY_MAX-1:0][WIDTH-1:0] value_all;
  logic [ENTRY_MAX-1:0][WIDTH-1:0] mask_all;

  // table write
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRY_NUM; entry++) begin
      if (i_write && (i_entry == ENTRY_IDX_W'(entry))) begin
        value_r[entry] <= i_wvalue;
        mask_r[entry]  <= i_wmask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int entry = 0; entry < ENTRY_NUM; entry++) begin
        if (i_write && (i_entry == ENTRY_IDX_W'(entry))) begin
          valid_r[entry] <= i_wvalid;
        end
      end
    end
  end

  // table read
  assign valid_all = ENTRY_MAX'(valid_r);
  assign value_all = (ENTRY_MAX * WIDTH)'(value_r);
  assign mask_all = (ENTRY_MAX * WIDTH)'(mask_r);
  assign o_rvalid = valid_all[i_entry];
  assign o_rvalue = valid_all[i_entry] ? value_all[i_entry] : '0;
  assign o_rmask = valid_all[i_entry] ? mask_all[i_entry] : '0;

  assign o_valid = valid_r;
  assign o_value = value_r;
  assign o_mask = mask_r;

  // pragma translate_off
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  if (ENTRY_NUM < 1 || ENTRY_NUM > ENTRY_MAX) begin : g_param_check
    $error("gec_tcam_store: ENTRY_NUM out of range");
  end

  a_read_unbuilt :
  assert property (32'(i_entry) >= ENTRY_NUM |-> !o_rvalid && o_rvalue == '0 && o_rmask == '0);
`endif
  // pragma translate_on

endmodule
