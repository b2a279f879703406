module gec_out_rec #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 114,
    parameter int PUSH_NUM = 4,
    parameter int POP_NUM = 4,
    parameter int BANK_NUM = 4,
    localparam int PUSH_W = $clog2(PUSH_NUM + 1),
    localparam int POP_W = $clog2(POP_NUM + 1),
    localparam int WINDOW = 3 * POP_NUM,
    localparam int CAPACITY = DEPTH + WINDOW - POP_NUM,
    localparam int COUNT_W = $clog2(CAPACITY + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [  PUSH_W-1:0]            i_push_num,
    input  logic [PUSH_NUM-1:0][WIDTH-1:0] i_push_data,
    input  logic [   POP_W-1:0]            i_pop_num,
    output logic [ POP_NUM-1:0][WIDTH-1:0] o_head,
    output logic [ COUNT_W-1:0]            o_count,
    output logic [PUSH_NUM-1:0]            o_room
);

  localparam int BANK_W = $clog2(BANK_NUM);
  localparam int ROW_NUM = DEPTH / BANK_NUM;
  localparam int ROW_W = $clog2(ROW_NUM);
  localparam int PTR_W = $clog2(DEPTH);
  localparam int HEAD_SPAN = (WINDOW + BANK_NUM - 1) / BANK_NUM;
  localparam int HEAD_ROW_W = (HEAD_SPAN > 2) ? $clog2(HEAD_SPAN) : 1;
  localparam int HEAD_ROWS = 1 << HEAD_ROW_W;
  localparam int FETCH_W = $clog2(WINDOW + 1);

  if (BANK_NUM < 2 || (1 << BANK_W) != BANK_NUM || (1 << PTR_W) != DEPTH ||
      PUSH_NUM < 1 || PUSH_NUM > BANK_NUM || POP_NUM < 1 || POP_NUM > BANK_NUM ||
      ROW_NUM < HEAD_ROWS) begin : g_bad_size
    $error("gec_out_rec needs power-of-two DEPTH and BANK_NUM, up to BANK_NUM pushes and pops");
  end

  // position p sits in bank p mod BANK_NUM, at ram row p / BANK_NUM and at
  // head row (p / BANK_NUM) mod HEAD_ROWS. The WINDOW positions from the
  // oldest are in the head or on their way to it, and later positions are in
  // the ram.
  logic [BANK_NUM-1:0][ HEAD_ROWS-1:0][WIDTH-1:0] head_r;

  logic [   PTR_W-1:0]                            wr_ptr_r;
  logic [   PTR_W-1:0]                            rd_ptr_r;
  logic [   PTR_W-1:0]                            fetch_ptr_r;
  logic [  PUSH_NUM:0][     PTR_W-1:0]            wr_next;
  logic [   POP_NUM:0][     PTR_W-1:0]            rd_next;
  logic [  PUSH_NUM:0][     PTR_W-1:0]            fetch_next;
  logic [ COUNT_W-1:0]                            count_r;
  logic [ COUNT_W-1:0]                            count_nxt;
  logic [ FETCH_W-1:0]                            fetch_r;
  logic [ FETCH_W-1:0]                            fetch_nxt;
  logic [PUSH_NUM-1:0]                            room_r;
  logic [PUSH_NUM-1:0]                            room_nxt;
  logic [PUSH_NUM-1:0]                            near_r;
  logic [PUSH_NUM-1:0]                            near_nxt;
  logic [  PUSH_NUM:0]                            push_hot;
  logic [   POP_NUM:0]                            pop_hot;

  // per bank rows of the write, read and fetch windows
  logic [BANK_NUM-1:0][     ROW_W-1:0]            wr_row_r;
  logic [BANK_NUM-1:0][HEAD_ROW_W-1:0]            rd_row_r;
  logic [BANK_NUM-1:0][     ROW_W-1:0]            fetch_row_r;

  // bank traffic
  logic [BANK_NUM-1:0]                            head_we;
  logic [BANK_NUM-1:0]                            ram_we;
  logic [BANK_NUM-1:0][     WIDTH-1:0]            bank_wdata;
  logic [   FETCH_W:0]                            fetch_num;
  logic [BANK_NUM-1:0]                            ram_re;
  logic [BANK_NUM-1:0][     WIDTH-1:0]            ram_rdata;
  logic [BANK_NUM-1:0]                            flight_r;
  logic [BANK_NUM-1:0][HEAD_ROW_W-1:0]            flight_row_r;
  logic [BANK_NUM-1:0][     WIDTH-1:0]            bank_rdata;

  // releases to the head inside the window, to the ram beyond it
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      logic [BANK_W-1:0] port;
      port = BANK_W'(b) - wr_ptr_r[BANK_W-1:0];
      head_we[b] = 1'b0;
      ram_we[b] = 1'b0;
      bank_wdata[b] = '0;
      for (int p = 0; p < PUSH_NUM; p++) begin
        if (port == BANK_W'(p) && PUSH_W'(p) < i_push_num) begin
          head_we[b] = near_r[p];
          ram_we[b]  = !near_r[p];
        end
        if (port == BANK_W'(p)) begin
          bank_wdata[b] = i_push_data[p];
        end
      end
    end
  end

  // ram fetch of the positions that entered the window in the last cycle
  always_comb begin
    logic [FETCH_W:0] limit;
    limit = (count_r < COUNT_W'(WINDOW)) ? (FETCH_W + 1)'(count_r) : (FETCH_W + 1)'(WINDOW);
    fetch_num = limit - (FETCH_W + 1)'(fetch_r);
    for (int b = 0; b < BANK_NUM; b++) begin
      logic [BANK_W-1:0] port;
      port = BANK_W'(b) - fetch_ptr_r[BANK_W-1:0];
      ram_re[b] = i_rst_n && int'(port) < int'(fetch_num);
    end
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank
    gec_ram_1r1w #(
        .DEPTH(ROW_NUM),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re[b]),
        .i_raddr(fetch_row_r[b]),
        .o_rdata(ram_rdata[b]),
        .i_we   (ram_we[b]),
        .i_waddr(wr_row_r[b]),
        .i_wdata(bank_wdata[b])
    );
  end

  // head rows, written by a release or by ram data that arrives
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANK_NUM; b++) begin
      for (int row = 0; row < HEAD_ROWS; row++) begin
        if (head_we[b] && wr_row_r[b][HEAD_ROW_W-1:0] == HEAD_ROW_W'(row)) begin
          head_r[b][row] <= bank_wdata[b];
        end else if (flight_r[b] && flight_row_r[b] == HEAD_ROW_W'(row)) begin
          head_r[b][row] <= ram_rdata[b];
        end
      end
    end
  end

  // oldest records, in order
  always_comb begin
    for (int b = 0; b < BANK_NUM; b++) begin
      bank_rdata[b] = head_r[b][rd_row_r[b]];
    end
    for (int k = 0; k < POP_NUM; k++) begin
      o_head[k] = bank_rdata[rd_ptr_r[BANK_W-1:0]+BANK_W'(k)];
    end
  end

  // pointer candidates, the fetch pointer stopping at the window end
  always_comb begin
    for (int n = 0; n <= PUSH_NUM; n++) begin
      push_hot[n] = int'(i_push_num) == n;
      wr_next[n] = wr_ptr_r + PTR_W'(n);
      fetch_next[n] = (int'(count_r) + n >= WINDOW) ? rd_ptr_r + PTR_W'(WINDOW) : wr_next[n];
    end
    for (int n = 0; n <= POP_NUM; n++) begin
      pop_hot[n] = int'(i_pop_num) == n;
      rd_next[n] = rd_ptr_r + PTR_W'(n);
    end
  end

  gec_out_ptr #(
      .PTR_W   (PTR_W),
      .BANK_NUM(BANK_NUM),
      .ROW_W   (ROW_W),
      .STEP_NUM(PUSH_NUM)
  ) u_wr_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hot  (push_hot),
      .i_next (wr_next),
      .o_ptr  (wr_ptr_r),
      .o_row  (wr_row_r)
  );

  gec_out_ptr #(
      .PTR_W   (PTR_W),
      .BANK_NUM(BANK_NUM),
      .ROW_W   (HEAD_ROW_W),
      .STEP_NUM(POP_NUM)
  ) u_rd_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hot  (pop_hot),
      .i_next (rd_next),
      .o_ptr  (rd_ptr_r),
      .o_row  (rd_row_r)
  );

  gec_out_ptr #(
      .PTR_W   (PTR_W),
      .BANK_NUM(BANK_NUM),
      .ROW_W   (ROW_W),
      .STEP_NUM(PUSH_NUM)
  ) u_fetch_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hot  (push_hot),
      .i_next (fetch_next),
      .o_ptr  (fetch_ptr_r),
      .o_row  (fetch_row_r)
  );

  // Counts as and-or selects among constant compares on the old count,
  // because the push and pop numbers arrive late in the cycle. Room for k + 1
  // more records, and whether record k of a push is near enough to the
  // oldest to go to the head.
  always_comb begin
    count_nxt = '0;
    fetch_nxt = '0;
    room_nxt  = '0;
    near_nxt  = '0;
    for (int push = 0; push <= PUSH_NUM; push++) begin
      for (int pop = 0; pop <= POP_NUM; pop++) begin
        logic hit;
        int   held;
        hit = push_hot[push] && pop_hot[pop];
        held = (int'(count_r) + push < WINDOW) ? int'(count_r) + push : WINDOW;
        count_nxt = count_nxt | ({COUNT_W{hit}} & COUNT_W'(int'(count_r) + push - pop));
        fetch_nxt = fetch_nxt | ({FETCH_W{hit}} & FETCH_W'(held - pop));
        for (int k = 0; k < PUSH_NUM; k++) begin
          room_nxt[k] = room_nxt[k] | (hit && int'(count_r) <= CAPACITY - 1 - k - push + pop);
          near_nxt[k] = near_nxt[k] | (hit && int'(count_r) < WINDOW - k - push + pop);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r      <= '0;
      fetch_r      <= '0;
      room_r       <= '1;
      near_r       <= '1;
      flight_r     <= '0;
      flight_row_r <= '0;
    end else begin
      count_r  <= count_nxt;
      fetch_r  <= fetch_nxt;
      room_r   <= room_nxt;
      near_r   <= near_nxt;
      flight_r <= ram_re;
      for (int b = 0; b < BANK_NUM; b++) begin
        flight_row_r[b] <= fetch_row_r[b][HEAD_ROW_W-1:0];
      end
    end
  end

  assign o_count = count_r;
  assign o_room  = room_r;

`ifndef SYNTHESIS
  // head occupancy, kept for the checks only
  logic [BANK_NUM-1:0][HEAD_ROWS-1:0] present_r;
  logic [BANK_NUM-1:0][HEAD_ROWS-1:0] present_nxt;
  logic [BANK_NUM-1:0][HEAD_ROWS-1:0] present_set;
  logic [BANK_NUM-1:0][HEAD_ROWS-1:0] present_clear;
  logic [ POP_NUM-1:0]                oldest_present;

  always_comb begin
    present_set   = '0;
    present_clear = '0;
    for (int b = 0; b < BANK_NUM; b++) begin
      if (head_we[b]) present_set[b][wr_row_r[b][HEAD_ROW_W-1:0]] = 1'b1;
      if (flight_r[b]) present_set[b][flight_row_r[b]] = 1'b1;
    end
    for (int k = 0; k < POP_NUM; k++) begin
      logic [BANK_W-1:0] bank;
      bank = rd_ptr_r[BANK_W-1:0] + BANK_W'(k);
      if (POP_W'(k) < i_pop_num) present_clear[bank][rd_row_r[bank]] = 1'b1;
      oldest_present[k] = present_r[bank][rd_row_r[bank]];
    end
    present_nxt = (present_r & ~present_clear) | present_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_r <= '0;
    end else begin
      present_r <= present_nxt;
    end
  end

  a_push_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_num <= PUSH_W'(PUSH_NUM));

  a_pop_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop_num <= POP_W'(POP_NUM));

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop_num) <= count_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(i_push_num) - (COUNT_W + 1)'(i_pop_num)
      <= (COUNT_W + 1)'(CAPACITY));

  a_count_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PTR_W'(count_r) == wr_ptr_r - rd_ptr_r);

  // the fetch pointer trails the window end by at most one cycle of pops
  a_fetch_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(fetch_r) == fetch_ptr_r - rd_ptr_r && COUNT_W'(fetch_r) <= count_r &&
      fetch_num <= (FETCH_W + 1)'(POP_NUM));

  // every record that can be loaded is in the head flops
  for (genvar k = 0; k < POP_NUM; k++) begin : g_oldest_check
    a_oldest_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      COUNT_W'(k) < count_r |-> oldest_present[k]);
  end

  for (genvar b = 0; b < BANK_NUM; b++) begin : g_bank_check
    // a head row is never written twice in one cycle or while it holds a record
    a_head_one_writer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_we[b] && flight_r[b] |-> wr_row_r[b][HEAD_ROW_W-1:0] != flight_row_r[b]);

    a_head_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (present_set[b] & present_r[b] & ~present_clear[b]) == '0);

    // no ram row is read and written in one cycle
    a_ram_row_apart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_re[b] && ram_we[b] |-> fetch_row_r[b] != wr_row_r[b]);
  end

  for (genvar k = 0; k < PUSH_NUM; k++) begin : g_room_check
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      room_r[k] == (int'(count_r) <= CAPACITY - 1 - k));

    a_near :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      near_r[k] == (int'(count_r) + k < WINDOW));
  end
`endif

endmodule
