module gec_pss_out
  import gec_pss_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // results in sequence order
    input  logic        [CLOSE_NUM_W-1:0] i_push_num,
    input  pss_result_t [  CLOSE_NUM-1:0] i_push_data,
    output logic        [CLOSE_NUM_W-1:0] o_lost,

    // result stream
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                   o_axis_tlast
);

  localparam int POP_NUM = AXIS_SLOTS;
  localparam int POP_W = $clog2(POP_NUM + 1);
  localparam int QUEUE_BANKS = 8;
  localparam int WINDOW = 3 * POP_NUM;
  localparam int CAPACITY = QUEUE_DEPTH + WINDOW - POP_NUM;
  localparam int COUNT_W = $clog2(CAPACITY + 1);
  localparam int SLOT_BYTES = RESULT_W / 8;

  if ($bits(pss_result_t) != RESULT_W || AXIS_KEEP_W != AXIS_SLOTS * SLOT_BYTES) begin : g_bad_size
    $error("gec_pss_out needs 128-bit results and one keep bit per stream byte");
  end

  // input register
  logic        [CLOSE_NUM_W-1:0]               in_num_r;
  pss_result_t [  CLOSE_NUM-1:0]               in_data_r;

  // queue
  logic        [  CLOSE_NUM-1:0]               keep;
  logic        [CLOSE_NUM_W-1:0]               queue_push_num;
  logic        [      POP_W-1:0]               queue_pop_num;
  logic        [    POP_NUM-1:0][RESULT_W-1:0] queue_head;
  logic        [    COUNT_W-1:0]               queue_count;
  logic        [  CLOSE_NUM-1:0]               queue_room;
  logic        [CLOSE_NUM_W-1:0]               lost_r;
  logic        [CLOSE_NUM_W-1:0]               lost_nxt;

  // stream register
  logic                                        out_load;
  logic        [      POP_W-1:0]               out_avail;
  logic                                        tvalid_r;
  logic                                        tvalid_nxt;
  logic        [AXIS_DATA_W-1:0]               tdata_r;
  logic        [AXIS_DATA_W-1:0]               tdata_nxt;
  logic        [AXIS_KEEP_W-1:0]               tkeep_r;
  logic        [AXIS_KEEP_W-1:0]               tkeep_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_num_r <= '0;
    end else begin
      in_num_r <= i_push_num;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_push_data;
  end

  // Loss in sequence order. The room seen by result k counts the k results
  // ahead of it, so the kept results are a prefix and the rest are lost.
  always_comb begin
    queue_push_num = '0;
    for (int k = 0; k < CLOSE_NUM; k++) begin
      keep[k] = CLOSE_NUM_W'(k) < in_num_r && queue_room[k];
      queue_push_num = queue_push_num + CLOSE_NUM_W'(keep[k]);
    end
    lost_nxt = in_num_r - queue_push_num;
  end

  gec_out_rec #(
      .DEPTH   (QUEUE_DEPTH),
      .WIDTH   (RESULT_W),
      .PUSH_NUM(CLOSE_NUM),
      .POP_NUM (POP_NUM),
      .BANK_NUM(QUEUE_BANKS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push_num (queue_push_num),
      .i_push_data(in_data_r),
      .i_pop_num  (queue_pop_num),
      .o_head     (queue_head),
      .o_count    (queue_count),
      .o_room     (queue_room)
  );

  // beat of the oldest results, held while the consumer stalls
  always_comb begin
    out_load  = !tvalid_r || i_axis_tready;
    out_avail = (queue_count < COUNT_W'(POP_NUM)) ? POP_W'(queue_count) : POP_W'(POP_NUM);
    tdata_nxt = '0;
    tkeep_nxt = '0;
    for (int slot = 0; slot < POP_NUM; slot++) begin
      if (POP_W'(slot) < out_avail) begin
        tdata_nxt[slot*RESULT_W+:RESULT_W]     = queue_head[slot];
        tkeep_nxt[slot*SLOT_BYTES+:SLOT_BYTES] = '1;
      end
    end
    queue_pop_num = out_load ? out_avail : '0;
    tvalid_nxt    = out_load ? out_avail != '0 : tvalid_r;
    if (!out_load) begin
      tdata_nxt = tdata_r;
      tkeep_nxt = tkeep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tvalid_r <= 1'b0;
      tkeep_r  <= '0;
      lost_r   <= '0;
    end else begin
      tvalid_r <= tvalid_nxt;
      tkeep_r  <= tkeep_nxt;
      lost_r   <= lost_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tdata_r <= tdata_nxt;
  end

  // gated so that no beat is offered in the first cycle of reset either
  assign o_axis_tvalid = tvalid_r && i_rst_n;
  assign o_axis_tdata  = tdata_r;
  assign o_axis_tkeep  = tkeep_r;
  assign o_axis_tlast  = 1'b1;
  assign o_lost        = lost_r;

`ifndef SYNTHESIS
  pss_result_t [AXIS_SLOTS-1:0] beat;

  assign beat = o_axis_tdata;

  a_push_num :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_num <= CLOSE_NUM_W'(CLOSE_NUM));

  // a result is lost only at a full queue, and nothing behind it is kept
  a_lost_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lost_nxt != '0 |-> int'(queue_count) + int'(queue_push_num) == CAPACITY);

  a_keep_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (keep & (keep + 1'b1)) == '0);

  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !i_axis_tready |=>
      o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tkeep
  ));

  a_axis_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid |-> o_axis_tkeep[SLOT_BYTES-1:0] == '1 &&
      (o_axis_tkeep & (o_axis_tkeep + 1'b1)) == '0);

  a_axis_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_axis_tvalid |-> o_axis_tkeep == '0);

  // a result pushed into an empty queue leaves OUT_LAT cycles later when the
  // register is free or taken
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && i_push_num != '0, OUT_LAT
  ) && $past(
      i_rst_n && queue_count == '0, OUT_LAT - 1
  ) && $past(
      i_rst_n && out_load
  ) |-> o_axis_tvalid && beat[0].seq == $past(
      i_push_data[0].seq, OUT_LAT
  ));

  // results of one beat rise in sequence number, gaps only where results were lost
  for (genvar slot = 1; slot < AXIS_SLOTS; slot++) begin : g_beat_check
    a_beat_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid && o_axis_tkeep[slot*SLOT_BYTES] |->
        beat[slot].seq - beat[slot-1].seq != '0 &&
        !(beat[slot].seq - beat[slot-1].seq >= SEQ_W'(1 << (SEQ_W - 1))));
  end
`endif

endmodule
