module gec_out_fifo #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 8,
    parameter int PORT_NUM = 4,
    localparam int NUM_W = $clog2(PORT_NUM + 1),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [   NUM_W-1:0]            i_push_num,
    input  logic [PORT_NUM-1:0][WIDTH-1:0] i_push_data,
    input  logic [   NUM_W-1:0]            i_pop_num,
    output logic [PORT_NUM-1:0][WIDTH-1:0] o_head,
    output logic [ COUNT_W-1:0]            o_count,
    output logic [PORT_NUM-1:0]            o_room
);

  localparam int BANK_W = $clog2(PORT_NUM);
  localparam int ROW_NUM = DEPTH / PORT_NUM;
  localparam int ROW_W = $clog2(ROW_NUM);
  localparam int PTR_W = $clog2(DEPTH);

  if (PORT_NUM < 2 || (1 << BANK_W) != PORT_NUM || (1 << PTR_W) != DEPTH || ROW_NUM < 2) begin : g_bad_size
    $error("gec_out_fifo needs power-of-two DEPTH and PORT_NUM with DEPTH >= 2 * PORT_NUM");
  end

  // entry at position p sits in bank p mod PORT_NUM, row p / PORT_NUM
  logic [PORT_NUM-1:0][ROW_NUM-1:0][WIDTH-1:0] mem_r;
  logic [   PTR_W-1:0]                         wr_ptr_r;
  logic [   PTR_W-1:0]                         rd_ptr_r;
  logic [  PORT_NUM:0][  PTR_W-1:0]            wr_next;
  logic [  PORT_NUM:0][  PTR_W-1:0]            rd_next;
  logic [ COUNT_W-1:0]                         count_r;
  logic [ COUNT_W-1:0]                         count_nxt;
  logic [PORT_NUM-1:0]                         room_r;
  logic [  PORT_NUM:0]                         push_hot;
  logic [  PORT_NUM:0]                         pop_hot;
  logic [PORT_NUM-1:0]                         room_nxt;

  logic [PORT_NUM-1:0]                         bank_we;
  logic [PORT_NUM-1:0][  ROW_W-1:0]            bank_wrow_r;
  logic [PORT_NUM-1:0][  WIDTH-1:0]            bank_wdata;
  logic [PORT_NUM-1:0][  ROW_W-1:0]            bank_rrow_r;
  logic [PORT_NUM-1:0][  WIDTH-1:0]            bank_rdata;

  // bank write steering
  always_comb begin
    for (int b = 0; b < PORT_NUM; b++) begin
      logic [BANK_W-1:0] port;
      port = BANK_W'(b) - wr_ptr_r[BANK_W-1:0];
      bank_we[b] = NUM_W'(port) < i_push_num;
      bank_wdata[b] = i_push_data[port];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < PORT_NUM; b++) begin
      if (bank_we[b]) begin
        mem_r[b][bank_wrow_r[b]] <= bank_wdata[b];
      end
    end
  end

  // head window, oldest first
  always_comb begin
    for (int b = 0; b < PORT_NUM; b++) begin
      bank_rdata[b] = mem_r[b][bank_rrow_r[b]];
    end
    for (int k = 0; k < PORT_NUM; k++) begin
      o_head[k] = bank_rdata[rd_ptr_r[BANK_W-1:0]+BANK_W'(k)];
    end
  end

  // pointers and rows
  always_comb begin
    for (int n = 0; n <= PORT_NUM; n++) begin
      push_hot[n] = int'(i_push_num) == n;
      pop_hot[n]  = int'(i_pop_num) == n;
      wr_next[n]  = wr_ptr_r + PTR_W'(n);
      rd_next[n]  = rd_ptr_r + PTR_W'(n);
    end
  end

  gec_out_ptr #(
      .PTR_W   (PTR_W),
      .BANK_NUM(PORT_NUM),
      .ROW_W   (ROW_W),
      .STEP_NUM(PORT_NUM)
  ) u_wr_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hot  (push_hot),
      .i_next (wr_next),
      .o_ptr  (wr_ptr_r),
      .o_row  (bank_wrow_r)
  );

  gec_out_ptr #(
      .PTR_W   (PTR_W),
      .BANK_NUM(PORT_NUM),
      .ROW_W   (ROW_W),
      .STEP_NUM(PORT_NUM)
  ) u_rd_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hot  (pop_hot),
      .i_next (rd_next),
      .o_ptr  (rd_ptr_r),
      .o_row  (bank_rrow_r)
  );

  // count and room as and-or selects among constant compares on the old
  // count, because the push and pop numbers arrive late in the cycle
  always_comb begin
    count_nxt = '0;
    room_nxt  = '0;
    for (int push = 0; push <= PORT_NUM; push++) begin
      for (int pop = 0; pop <= PORT_NUM; pop++) begin
        logic hit;
        hit = push_hot[push] && pop_hot[pop];
        count_nxt = count_nxt | ({COUNT_W{hit}} & COUNT_W'(int'(count_r) + push - pop));
        for (int k = 0; k < PORT_NUM; k++) begin
          room_nxt[k] = room_nxt[k] | (hit && int'(count_r) <= DEPTH - 1 - k - push + pop);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      room_r  <= '1;
    end else begin
      count_r <= count_nxt;
      room_r  <= room_nxt;
    end
  end

  assign o_count = count_r;
  assign o_room  = room_r;

`ifndef SYNTHESIS
  a_push_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_num <= NUM_W'(PORT_NUM));

  a_pop_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_num <= NUM_W'(PORT_NUM));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop_num) <= count_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(i_push_num) - (COUNT_W + 1)'(i_pop_num)
      <= (COUNT_W + 1)'(DEPTH));

  for (genvar k = 0; k < PORT_NUM; k++) begin : g_room_check
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_r[k] == (int'(count_r) <= DEPTH - 1 - k));
  end

  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == COUNT_W'(DEPTH)) || (PTR_W'(count_r) == wr_ptr_r - rd_ptr_r));
`endif

endmodule
