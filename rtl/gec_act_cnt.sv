module gec_act_cnt
  import gec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // counter queue pushes
    input logic       [CNT_PUSH_NUM-1:0] i_push_valid,
    input cnt_entry_t [CNT_PUSH_NUM-1:0] i_push_entry,

    // counter command
    input  op_e                        i_cmd_op,
    input  rule_idx_t                  i_cmd_rule,
    input  logic      [ PKT_CNT_W-1:0] i_cmd_packets,
    input  logic      [BYTE_CNT_W-1:0] i_cmd_bytes,
    output logic                       o_tok_done,
    output counter_t                   o_tok_value
);

  localparam int RULE_NUM = 2 ** RULE_IDX_W;
  localparam int QUEUE_PTR_W = $clog2(CNT_QUEUE_DEPTH);
  localparam int QUEUE_CNT_W = QUEUE_PTR_W + 1;
  localparam int PUSH_CNT_W = $clog2(CNT_PUSH_NUM + 1);

  typedef struct packed {
    logic [BYTE_CNT_W-1:0] bytes;
    logic [PKT_CNT_W-1:0]  packets;
  } bank_word_t;

  localparam int BANK_W = $bits(bank_word_t);

  // queue
  cnt_entry_t [CNT_QUEUE_DEPTH-1:0] queue_r;
  cnt_entry_t [CNT_QUEUE_DEPTH-1:0] queue_nxt;
  logic       [    QUEUE_PTR_W-1:0] wr_ptr_r;
  logic       [    QUEUE_PTR_W-1:0] rd_ptr_r;
  logic       [    QUEUE_CNT_W-1:0] count_r;
  logic       [     PUSH_CNT_W-1:0] push_num;
  logic                             pop;
  cnt_entry_t                       head;

  // address stage
  logic                             addr_valid_r;
  logic                             addr_tok_r;
  rule_idx_t                        addr_rule_r;
  len_t                             addr_length_r;

  // ram data stage
  logic                             data_valid_r;
  logic                             data_tok_r;
  rule_idx_t                        data_rule_r;
  len_t                             data_length_r;
  logic                             data_written_r;
  logic                             data_fwd_write_r;
  logic                             data_fwd_last_r;
  bank_word_t                       data_base;
  bank_word_t                       ram_rdata;

  // add stage
  logic                             add_valid_r;
  logic                             add_tok_r;
  rule_idx_t                        add_rule_r;
  len_t                             add_length_r;
  bank_word_t                       add_base_r;
  logic                             add_fwd_r;
  bank_word_t                       add_base;
  bank_word_t                       add_sum;

  // write-back stage
  logic                             write_valid_r;
  rule_idx_t                        write_rule_r;
  bank_word_t                       write_value_r;
  bank_word_t                       write_value_nxt;

  // previous write-back, missed by the read issued in its cycle
  bank_word_t                       last_value_r;

  // valid bitmap
  logic       [       RULE_NUM-1:0] written_r;

  logic                             tok_done_r;
  bank_word_t                       tok_value_r;

  // queue push
  always_comb begin
    push_num = '0;
    for (int slot = 0; slot < CNT_PUSH_NUM; slot++) begin
      push_num += PUSH_CNT_W'(i_push_valid[slot]);
    end
  end

  always_comb begin
    queue_nxt = queue_r;
    for (int entry = 0; entry < CNT_QUEUE_DEPTH; entry++) begin
      for (int slot = 0; slot < CNT_PUSH_NUM; slot++) begin
        if (i_push_valid[slot] && wr_ptr_r + QUEUE_PTR_W'(slot) == QUEUE_PTR_W'(entry)) begin
          queue_nxt[entry] = i_push_entry[slot];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // queue pop, one entry a cycle
  assign pop  = count_r != '0;
  assign head = queue_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + QUEUE_PTR_W'(push_num);
      rd_ptr_r <= rd_ptr_r + QUEUE_PTR_W'(pop);
      count_r  <= count_r + QUEUE_CNT_W'(push_num) - QUEUE_CNT_W'(pop);
    end
  end

  // address stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_valid_r <= 1'b0;
    end else begin
      addr_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_tok_r    <= head.tok;
    addr_rule_r   <= head.tok ? i_cmd_rule : head.rule;
    addr_length_r <= head.length;
  end

  gec_ram_1r1w #(
      .DEPTH(RULE_NUM),
      .WIDTH(BANK_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (addr_valid_r),
      .i_raddr(addr_rule_r),
      .o_rdata(ram_rdata),
      .i_we   (write_valid_r),
      .i_waddr(write_rule_r),
      .i_wdata(write_value_r)
  );

  // ram data stage
  // The ram read misses the write-backs of the three entries ahead. The entry
  // now in the add stage is forwarded one stage later, the other two here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r     <= 1'b0;
      data_fwd_write_r <= 1'b0;
      data_fwd_last_r  <= 1'b0;
    end else begin
      data_valid_r     <= addr_valid_r;
      data_fwd_write_r <= addr_valid_r && add_valid_r && add_rule_r == addr_rule_r;
      data_fwd_last_r  <= addr_valid_r && write_valid_r && write_rule_r == addr_rule_r;
    end
  end

  always_ff @(posedge i_clk) begin
    data_tok_r     <= addr_tok_r;
    data_rule_r    <= addr_rule_r;
    data_length_r  <= addr_length_r;
    data_written_r <= written_r[addr_rule_r];
  end

  always_comb begin
    if (data_fwd_write_r) begin
      data_base = write_value_r;
    end else if (data_fwd_last_r) begin
      data_base = last_value_r;
    end else if (data_written_r) begin
      data_base = ram_rdata;
    end else begin
      data_base = '0;
    end
  end

  // add stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
      add_fwd_r   <= 1'b0;
    end else begin
      add_valid_r <= data_valid_r;
      add_fwd_r   <= data_valid_r && add_valid_r && add_rule_r == data_rule_r;
    end
  end

  always_ff @(posedge i_clk) begin
    add_tok_r    <= data_tok_r;
    add_rule_r   <= data_rule_r;
    add_length_r <= data_length_r;
    add_base_r   <= data_base;
  end

  assign add_base        = add_fwd_r ? write_value_r : add_base_r;
  assign add_sum.packets = add_base.packets + PKT_CNT_W'(1);
  assign add_sum.bytes   = add_base.bytes + BYTE_CNT_W'(add_length_r);

  // A token writes back too. A read keeps the value, so every entry in the
  // pipeline is a writer and forwarding needs no exceptions.
  always_comb begin
    write_value_nxt = add_sum;
    if (add_tok_r) begin
      unique case (i_cmd_op)
        OP_WRITE: begin
          write_value_nxt.packets = i_cmd_packets;
          write_value_nxt.bytes   = i_cmd_bytes;
        end
        OP_READ_CLEAR: write_value_nxt = '0;
        default:       write_value_nxt = add_base;
      endcase
    end
  end

  // write-back stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= add_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_rule_r  <= add_rule_r;
    write_value_r <= write_value_nxt;
    last_value_r  <= write_value_r;
  end

  // valid bitmap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (write_valid_r) begin
      written_r[write_rule_r] <= 1'b1;
    end
  end

  // token result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_done_r <= 1'b0;
    end else begin
      tok_done_r <= add_valid_r && add_tok_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid_r && add_tok_r) begin
      tok_value_r <= add_base;
    end
  end

  assign o_tok_done          = tok_done_r;
  assign o_tok_value.bytes   = tok_value_r.bytes;
  assign o_tok_value.rsvd    = '0;
  assign o_tok_value.packets = tok_value_r.packets;

  // pragma translate_off
`ifndef SYNTHESIS
  for (genvar slot = 1; slot < CNT_PUSH_NUM; slot++) begin : g_check_slot
    a_push_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_push_valid[slot] |-> i_push_valid[slot-1]);
  end

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(push_num) <= CNT_QUEUE_DEPTH + 32'(pop));

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= CNT_QUEUE_DEPTH);

  a_queue_empty_ptrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == '0 |-> wr_ptr_r == rd_ptr_r);

  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_valid_r && add_tok_r |-> i_cmd_op inside {OP_READ, OP_WRITE, OP_READ_CLEAR});
`endif
  // pragma translate_on

endmodule
