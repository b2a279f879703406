module gec_out_rec_props #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 8,
    parameter int PUSH_NUM = 4,
    parameter int POP_NUM = 4,
    parameter int BANK_NUM = 4,
    localparam int PUSH_W = $clog2(PUSH_NUM + 1),
    localparam int POP_W = $clog2(POP_NUM + 1),
    localparam int WINDOW = 3 * POP_NUM,
    localparam int CAPACITY = DEPTH + WINDOW - POP_NUM,
    localparam int COUNT_W = $clog2(CAPACITY + 1)
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [  PUSH_W-1:0]            i_push_num,
    input logic [PUSH_NUM-1:0][WIDTH-1:0] i_push_data,
    input logic [   POP_W-1:0]            i_pop_num,
    input logic [ POP_NUM-1:0][WIDTH-1:0] o_head,
    input logic [ COUNT_W-1:0]            o_count,
    input logic [PUSH_NUM-1:0]            o_room,

    // tracked record choice, used by the proof only
    input logic                        i_pick,
    input logic [$clog2(PUSH_NUM)-1:0] i_pick_port
);

  localparam int PORT_W = $clog2(PUSH_NUM);
  localparam int HEAD_W = $clog2(POP_NUM);
  localparam int WIDE_W = COUNT_W + 2;

  // tracked record choice, free in the proof and drawn at random in simulation
  logic                pick;
  logic [  PORT_W-1:0] pick_port;

  // abstract occupancy and the tracked record
  logic [  WIDE_W-1:0] model_count_r;
  logic [  WIDE_W-1:0] model_count_nxt;
  logic                tag_live_r;
  logic [  WIDE_W-1:0] tag_ahead_r;
  logic [   WIDTH-1:0] tag_data_r;
  logic                tag_take;
  logic                tag_leave;
  logic                tag_visible;
  logic                head_ok;
  logic                room_ok;
  logic                push_rule;
  logic                pop_rule;
  logic [PUSH_NUM-1:0] room_model;

`ifdef FORMAL
  assign pick      = i_pick;
  assign pick_port = i_pick_port;
`else
  logic [7:0] pick_draw_r;
  logic       unused_pick;

  assign unused_pick = ^{i_pick, i_pick_port};

  always_ff @(posedge i_clk) begin
    pick_draw_r <= 8'($urandom);
  end

  assign pick      = pick_draw_r[7:5] == '0;
  assign pick_port = pick_draw_r[PORT_W-1:0];
`endif

  assign model_count_nxt = model_count_r + WIDE_W'(i_push_num) - WIDE_W'(i_pop_num);
  assign tag_take = !tag_live_r && pick && (PUSH_W'(pick_port) < i_push_num);
  assign tag_leave = tag_live_r && (WIDE_W'(i_pop_num) > tag_ahead_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      tag_live_r    <= 1'b0;
      tag_ahead_r   <= '0;
    end else begin
      model_count_r <= model_count_nxt;
      if (tag_take) begin
        tag_live_r  <= 1'b1;
        tag_ahead_r <= model_count_r - WIDE_W'(i_pop_num) + WIDE_W'(pick_port);
      end else if (tag_leave) begin
        tag_live_r <= 1'b0;
      end else if (tag_live_r) begin
        tag_ahead_r <= tag_ahead_r - WIDE_W'(i_pop_num);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_take) begin
      tag_data_r <= i_push_data[pick_port];
    end
  end

  // expected views of the store
  always_comb begin
    for (int k = 0; k < PUSH_NUM; k++) begin
      room_model[k] = model_count_r + WIDE_W'(k + 1) <= WIDE_W'(CAPACITY);
    end
    tag_visible = tag_live_r && tag_ahead_r < WIDE_W'(POP_NUM);
    head_ok = o_head[tag_ahead_r[HEAD_W-1:0]] == tag_data_r;
    room_ok = o_room == room_model;
    push_rule = i_push_num <= PUSH_W'(PUSH_NUM)
        && (i_push_num == '0 || o_room[PORT_W'(i_push_num - PUSH_W'(1))]);
    pop_rule = i_pop_num <= POP_W'(POP_NUM) && COUNT_W'(i_pop_num) <= o_count;
  end

`ifdef FORMAL
  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Every record but the tracked one carries zero, so that a lost or
  // duplicated copy of the tracked record shows in the head. The store never
  // looks at the data, so this loses no generality and keeps the proof small.
  logic marked_ok;
  logic alone_ok;

  always_comb begin
    marked_ok = 1'b1;
    alone_ok  = 1'b1;
    for (int k = 0; k < PUSH_NUM; k++) begin
      if (PUSH_W'(k) < i_push_num) begin
        marked_ok = marked_ok &&
          i_push_data[k] == ((tag_take && pick_port == PORT_W'(k)) ? '1 : '0);
      end
    end
    for (int k = 0; k < POP_NUM; k++) begin
      if (WIDE_W'(k) < model_count_r && !(tag_visible && tag_ahead_r == WIDE_W'(k))) begin
        alone_ok = alone_ok && o_head[k] == '0;
      end
    end
  end

  m_marked :
  assume property (@(posedge i_clk) !i_rst_n || marked_ok);

  // push and pop rules
  m_push_rule :
  assume property (@(posedge i_clk) !i_rst_n || push_rule);

  m_pop_rule :
  assume property (@(posedge i_clk) !i_rst_n || pop_rule);

  // occupancy, no overflow or underflow
  f_count :
  assert property (@(posedge i_clk) !i_rst_n || WIDE_W'(o_count) == model_count_r);

  f_count_bound :
  assert property (@(posedge i_clk) !i_rst_n || model_count_r <= WIDE_W'(CAPACITY));

  f_room :
  assert property (@(posedge i_clk) !i_rst_n || room_ok);

  // the tracked record stays inside and reaches the head at its place
  f_tag_inside :
  assert property (@(posedge i_clk) !i_rst_n || !tag_live_r || tag_ahead_r < model_count_r);

  f_tag_head :
  assert property (@(posedge i_clk) !i_rst_n || !tag_visible || head_ok);

  f_tag_alone :
  assert property (@(posedge i_clk) !i_rst_n || alone_ok);
`else
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_push_rule :
  assert property (i_push_num != '0 |-> push_rule);

  a_pop_rule :
  assert property (i_pop_num != '0 |-> pop_rule);

  a_count :
  assert property (1'b1 |-> WIDE_W'(o_count) == model_count_r && model_count_r <= WIDE_W'(CAPACITY));

  a_room :
  assert property (1'b1 |-> o_room == room_model);

  a_tag_inside :
  assert property (tag_live_r |-> tag_ahead_r < model_count_r);

  a_tag_head :
  assert property (tag_visible |-> o_head[tag_ahead_r[HEAD_W-1:0]] == tag_data_r);
`endif

endmodule
