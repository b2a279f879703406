module gec_out_rec_formal #(
    parameter int DEPTH = 8,
    parameter int WIDTH = 1,
    parameter int PUSH_NUM = 2,
    parameter int POP_NUM = 2,
    parameter int BANK_NUM = 2,
    localparam int PUSH_W = $clog2(PUSH_NUM + 1),
    localparam int POP_W = $clog2(POP_NUM + 1),
    localparam int COUNT_W = $clog2(DEPTH + 2 * POP_NUM + 1)
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input logic [          PUSH_W-1:0]            i_push_num,
    input logic [        PUSH_NUM-1:0][WIDTH-1:0] i_push_data,
    input logic [           POP_W-1:0]            i_pop_num,
    input logic                                   i_pick,
    input logic [$clog2(PUSH_NUM)-1:0]            i_pick_port
);

  logic [ POP_NUM-1:0][WIDTH-1:0] head;
  logic [ COUNT_W-1:0]            count;
  logic [PUSH_NUM-1:0]            room;

  gec_out_rec #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .PUSH_NUM(PUSH_NUM),
      .POP_NUM (POP_NUM),
      .BANK_NUM(BANK_NUM)
  ) u_rec (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push_num (i_push_num),
      .i_push_data(i_push_data),
      .i_pop_num  (i_pop_num),
      .o_head     (head),
      .o_count    (count),
      .o_room     (room)
  );

  gec_out_rec_props #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .PUSH_NUM(PUSH_NUM),
      .POP_NUM (POP_NUM),
      .BANK_NUM(BANK_NUM)
  ) u_props (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push_num (i_push_num),
      .i_push_data(i_push_data),
      .i_pop_num  (i_pop_num),
      .o_head     (head),
      .o_count    (count),
      .o_room     (room),
      .i_pick     (i_pick),
      .i_pick_port(i_pick_port)
  );

endmodule
