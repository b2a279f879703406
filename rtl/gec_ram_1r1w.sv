module gec_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 112,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // A read of the address written in the same cycle returns the old entry in
  // the behavioral model and is undefined in the macros. Callers forward the
  // new value themselves, so neither result is ever used.

`ifdef GEC_ASAP7_MACROS

  // asap7 macros, 128 x 64 tiles
  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROW_NUM = DEPTH / TILE_DEPTH;
  localparam int COL_NUM = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROW_NUM > 1) ? $clog2(ROW_NUM) : 1;

  if (DEPTH % TILE_DEPTH == 0) begin : g_macro
    logic [           ROW_NUM-1:0][COL_NUM*TILE_WIDTH-1:0] row_rdata;
    logic [COL_NUM*TILE_WIDTH-1:0]                         wdata_pad;
    logic [             ROW_W-1:0]                         rrow;
    logic [             ROW_W-1:0]                         wrow;
    logic [             ROW_W-1:0]                         rrow_r;

    assign wdata_pad = (COL_NUM * TILE_WIDTH)'(i_wdata);
    assign rrow      = ROW_W'(i_raddr >> TILE_ADDR_W);
    assign wrow      = ROW_W'(i_waddr >> TILE_ADDR_W);

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    assign o_rdata = WIDTH'(row_rdata[rrow_r]);

    for (genvar row = 0; row < ROW_NUM; row++) begin : g_row
      for (genvar col = 0; col < COL_NUM; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_re && rrow == ROW_W'(row)),
            .raddr_in (i_raddr[TILE_ADDR_W-1:0]),
            .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (i_we && wrow == ROW_W'(row)),
            .waddr_in (i_waddr[TILE_ADDR_W-1:0]),
            .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end
  end else begin : g_no_macro
    $error("gec_ram_1r1w: no ASAP7 macro tiling for %0d x %0d", DEPTH, WIDTH);
  end

`else

  // behavioral model
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem[i_raddr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
  end

`endif

  // pragma translate_off
`ifndef SYNTHESIS
  a_raddr_known :
  assert property (@(posedge i_clk) i_re |-> !$isunknown(i_raddr));
  a_waddr_known :
  assert property (@(posedge i_clk) i_we |-> !$isunknown(i_waddr));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH);
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH);
`endif
  // pragma translate_on

endmodule
