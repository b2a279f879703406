module gec_ing_hq_props
  import gec_pkg::*;
#(
    parameter int HQ_NUM = HQ_DEPTH
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic     [         2:0] i_push_num,
    input logic                    i_tok_req,
    input seq_t                    i_tok_seq,
    input logic     [ SEG_NUM-1:0] i_sop_en,
    input seq_t     [ SEG_NUM-1:0] i_sop_seq,
    input lane_in_t [LANE_NUM-1:0] o_lane_in,
    input logic     [LANE_NUM-1:0] o_disp_en,
    input logic     [LANE_NUM-1:0] o_disp_aged,
    input logic     [LANE_NUM-1:0] o_disp_lane,

    // tracked frame choice
    input logic                       i_pick,
    input logic [$clog2(SEG_NUM)-1:0] i_pick_port
);

  // frame counts wide enough for the frames in the queue and the dispatch register
  localparam int NUM_W = $clog2(HQ_NUM) + 2;
  localparam int AGE_W = 6;

  // a queued frame leaves at most this many cycles after its entry is written:
  // the age limit from its capture end, plus the capture window and the
  // frames and token ahead of it
  localparam int FRAME_BOUND = AGE_LIMIT + CAPTURE_LAT + 8;

  // a token reaches the lanes at most this many cycles after its request
  localparam int TOK_BOUND = FRAME_BOUND + 4;

  // frame counts at entry and departure
  logic [NUM_W-1:0] in_num_r;
  logic [NUM_W-1:0] in_num;
  logic [NUM_W-1:0] out_num_r;
  logic [NUM_W-1:0] out_num;
  logic [NUM_W-1:0] pick_before;

  // tracked frame
  logic             tag_take;
  logic             tag_live_r;
  logic [NUM_W-1:0] tag_index_r;
  seq_t             tag_seq_r;
  logic [AGE_W-1:0] tag_age_r;
  logic             tag_leave;
  logic             tag_sent;
  logic             tag_lane;
  logic             check_r;
  logic             check_lane_r;

  // token
  logic [NUM_W-1:0] alloc_num_r;
  logic [NUM_W-1:0] tok_rank_r;
  logic             tok_pend_r;
  seq_t             tok_seq_r;
  logic [AGE_W-1:0] tok_age_r;
  logic             tok_lane;
  logic             tok_waiting;
  logic             tag_before_tok;

  // lane order
  logic             last_valid_r;
  seq_t             last_seq_r;

  logic             lane_check_ok;
  logic             tok_alone;
  logic             order_ok;

  function automatic logic seq_less(seq_t first, seq_t second);
    return seq_t'(second - first - seq_t'(1)) < seq_t'(1 << (SEQ_W - 1));
  endfunction

  always_comb begin
    in_num = '0;
    pick_before = '0;
    for (int k = 0; k < SEG_NUM; k++) begin
      if (k < 32'(i_pick_port) && i_sop_en[k]) pick_before = pick_before + NUM_W'(1);
      in_num = in_num + NUM_W'(i_sop_en[k]);
    end
    out_num   = NUM_W'(o_disp_en[0]) + NUM_W'(o_disp_en[1]);
    tag_take  = !tag_live_r && i_pick && i_sop_en[i_pick_port];

    // departure of the tracked frame, first or second of the cycle
    tag_leave = 1'b0;
    tag_sent  = 1'b0;
    tag_lane  = 1'b0;
    for (int j = 0; j < 2; j++) begin
      if (tag_live_r && o_disp_en[j] && out_num_r + NUM_W'(j) == tag_index_r) begin
        tag_leave = 1'b1;
        tag_sent  = !o_disp_aged[j];
        tag_lane  = o_disp_lane[j];
      end
    end

    tok_lane = o_lane_in[0].tok;
    tok_waiting = tok_pend_r && !tok_lane;
    tag_before_tok = seq_less(tag_seq_r, tok_seq_r);
    lane_check_ok = o_lane_in[check_lane_r].valid && o_lane_in[check_lane_r].seq == tag_seq_r;
    tok_alone = o_lane_in[1].tok && !o_lane_in[0].valid && !o_lane_in[1].valid;
    order_ok = (!o_lane_in[1].valid ||
                (o_lane_in[0].valid && seq_less(o_lane_in[0].seq, o_lane_in[1].seq))) &&
        (!o_lane_in[0].valid || !last_valid_r || seq_less(last_seq_r, o_lane_in[0].seq));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_num_r     <= '0;
      alloc_num_r  <= '0;
      out_num_r    <= '0;
      tag_live_r   <= 1'b0;
      tag_age_r    <= '0;
      check_r      <= 1'b0;
      tok_pend_r   <= 1'b0;
      tok_age_r    <= '0;
      last_valid_r <= 1'b0;
    end else begin
      in_num_r <= in_num_r + in_num;
      alloc_num_r <= alloc_num_r + NUM_W'(i_push_num);
      out_num_r <= out_num_r + out_num;
      check_r <= tag_leave && tag_sent;
      if (tag_take) begin
        tag_live_r <= 1'b1;
        tag_age_r  <= '0;
      end else if (tag_leave) begin
        tag_live_r <= 1'b0;
      end else if (tag_live_r && tag_age_r != '1) begin
        tag_age_r <= tag_age_r + AGE_W'(1);
      end
      if (i_tok_req) begin
        tok_pend_r <= 1'b1;
        tok_age_r  <= '0;
      end else if (tok_lane) begin
        tok_pend_r <= 1'b0;
      end else if (tok_pend_r && tok_age_r != '1) begin
        tok_age_r <= tok_age_r + AGE_W'(1);
      end
      if (o_lane_in[0].valid) last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_take) begin
      tag_index_r <= in_num_r + pick_before;
      tag_seq_r   <= i_sop_seq[i_pick_port];
    end
    check_lane_r <= tag_lane;
    if (i_tok_req) begin
      tok_seq_r  <= i_tok_seq;
      tok_rank_r <= alloc_num_r + NUM_W'(i_push_num);
    end
    if (o_lane_in[1].valid) last_seq_r <= o_lane_in[1].seq;
    else if (o_lane_in[0].valid) last_seq_r <= o_lane_in[0].seq;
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

  // one token at a time
  m_one_token :
  assume property (@(posedge i_clk) !i_rst_n || !i_tok_req || !tok_pend_r);

`ifndef FORMAL_SKIP_ORDER
  // at most two per cycle, lane 1 only with lane 0
  f_lane_pair :
  assert property (@(posedge i_clk) !i_rst_n || !o_lane_in[1].valid || o_lane_in[0].valid);

  // the tracked frame leaves as the departure of its own rank, on the lane named and with its
  // own sequence number, so frames leave in arrival order
`ifndef FORMAL_SKIP_TAG
  f_tag_lane :
  assert property (@(posedge i_clk) !i_rst_n || !check_r || lane_check_ok);
`endif

  // a token goes alone, after every frame allocated before it and before every later one
  f_tok_alone :
  assert property (@(posedge i_clk) !i_rst_n || !tok_lane || (tok_alone && tok_pend_r));

  f_tok_rank :
  assert property (@(posedge i_clk) !i_rst_n || !tok_lane || out_num_r == tok_rank_r);
`endif

`ifndef FORMAL_SKIP_BOUND
  // every queued frame leaves within the bound, and every token reaches the lanes
  f_tag_bound :
  assert property (@(posedge i_clk) !i_rst_n || !tag_live_r || 32'(tag_age_r) <= FRAME_BOUND);

  f_tok_bound :
  assert property (@(posedge i_clk) !i_rst_n || !tok_pend_r || 32'(tok_age_r) <= TOK_BOUND);
`endif

`else
  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_lane_order :
  assert property (o_lane_in[1].valid |-> o_lane_in[0].valid && order_ok);

  a_lane_order_cycles :
  assert property (o_lane_in[0].valid |-> order_ok);

  a_tag_lane :
  assert property (tag_leave && tag_sent |=> lane_check_ok);

  a_tag_bound :
  assert property (tag_live_r |-> 32'(tag_age_r) <= FRAME_BOUND);

  a_tok_alone :
  assert property (tok_lane |-> tok_alone && tok_pend_r);

  a_tok_after_earlier :
  assert property (tok_lane && tag_live_r |-> !tag_before_tok);

  a_tok_before_later :
  assert property (tok_waiting && tag_leave |-> tag_before_tok);

  a_tok_bound :
  assert property (tok_pend_r |-> 32'(tok_age_r) <= TOK_BOUND);

  a_tok_rank :
  assert property (tok_lane |-> out_num_r == tok_rank_r);

  a_one_token :
  assert property (i_tok_req |-> !tok_pend_r);
`endif

endmodule
