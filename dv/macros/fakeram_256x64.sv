module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] mem[DEPTH];

  // The Liberty gives no read data for a write cycle, so the output goes to X
  // there. A caller that uses it then reads garbage in simulation.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  // pragma translate_off
`ifndef SYNTHESIS
  a_ce_known :
  assert property (@(posedge clk) !$isunknown(ce_in));
  a_ctrl_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}));
`endif
  // pragma translate_on

endmodule
