module gec_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef GEC_ASAP7_MACROS

  // asap7 macro
  if (DEPTH == 256 && WIDTH == 64) begin : g_macro
    fakeram_256x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (i_wdata),
        .rd_out (o_rdata)
    );
  end else begin : g_no_macro
    $error("gec_ram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
  end

`else

  // behavioral model
  // A write cycle also reads the old entry, as the macro does. Callers must
  // not rely on read data after a write cycle.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      o_rdata <= mem[i_addr];
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end
  end

`endif

  // pragma translate_off
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH);
`endif
  // pragma translate_on

endmodule
