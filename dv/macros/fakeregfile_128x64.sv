module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int DEPTH = 128;
  localparam int WIDTH = 64;

  logic [WIDTH-1:0] mem[DEPTH];

  // write, mask bit high writes the data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // read
  // A read of the entry written on the same edge returns X, because the
  // Liberty leaves that collision undefined. The output holds while ren_in
  // is low.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && raddr_in == waddr_in) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

  // pragma translate_off
`ifndef SYNTHESIS
  a_ren_known :
  assert property (@(posedge rclk) !$isunknown(ren_in));
  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in));
  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}));
`endif
  // pragma translate_on

endmodule
