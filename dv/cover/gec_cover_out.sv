module gec_cover_out
  import gec_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input lane_res_t [LANE_NUM-1:0] i_res,
    input logic      [ SEG_NUM-1:0] i_rel_valid,
    input rec_t      [ SEG_NUM-1:0] i_rel_rec,
    input cmd_t                     i_cmd,
    input out_ev_t                  i_ev
);

  logic               tok_pend_r;
  seq_t               tok_seq_r;
  logic               tok_pend;
  seq_t               tok_seq;
  logic               tok_in;
  logic               tok_release;
  logic               tok_split;
  logic [SEG_NUM-1:0] rel_before;
  logic [SEG_NUM-1:0] rel_after;

  // default and counter tokens wait in gec_out for the frames ahead of them
  assign tok_in = i_res[0].meta.tok && !i_res[0].meta.valid &&
      (i_cmd.table_id == TBL_DEFAULT || i_cmd.table_id == TBL_COUNTER);
  assign tok_pend = tok_pend_r || tok_in;
  assign tok_seq = tok_in ? i_res[0].meta.seq : tok_seq_r;

  // a token takes the sequence number of the next frame
  always_comb begin
    for (int i = 0; i < SEG_NUM; i++) begin
      seq_t distance;
      distance      = i_rel_rec[i].seq - tok_seq;
      rel_before[i] = i_rel_valid[i] && distance[SEQ_W-1];
      rel_after[i]  = i_rel_valid[i] && !distance[SEQ_W-1];
    end
  end

  assign tok_release = tok_pend && |rel_after;
  assign tok_split   = tok_release && |rel_before;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok_pend_r <= 1'b0;
      tok_seq_r  <= '0;
    end else begin
      tok_pend_r <= tok_pend && !tok_release;
      tok_seq_r  <= tok_seq;
    end
  end

  cp_token_split_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tok_split);

  cp_demoted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev.demoted != '0);

  cp_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev.lost != '0);

  cp_demoted_and_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev.demoted != '0 && i_ev.lost != '0);

endmodule
