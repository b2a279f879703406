module gec_pss_cover
  import gec_pss_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic       [            SEG_NUM-1:0] i_seg_valid,
    input logic       [            SEG_NUM-1:0] i_seg_sop,
    input pss_close_t [          CLOSE_NUM-1:0] i_close,
    input pss_hit_t   [            SEG_NUM-1:0] i_hit,
    input logic       [        CLOSE_NUM_W-1:0] i_push_num,
    input logic       [        CLOSE_NUM_W-1:0] i_lost,
    input logic                                i_commit_pending,
    input logic       [           BANK_NUM-1:0] i_bank_busy,
    input logic                                i_active_bank,
    input logic                                i_bvalid,
    input logic       [                    1:0] i_bresp
);

  logic [CLOSE_NUM-1:0] close_oversize;
  logic [CLOSE_NUM-1:0] close_timeout;
  logic [CLOSE_NUM-1:0] close_bus_err;
  logic [  SEG_NUM-1:0] first_end_low;

  always_comb begin
    for (int e = 0; e < CLOSE_NUM; e++) begin
      close_oversize[e] = i_close[e].valid && i_close[e].oversize;
      close_timeout[e]  = i_close[e].valid && i_close[e].timeout;
      close_bus_err[e]  = i_close[e].valid && i_close[e].bus_err;
    end
  end

  // a first match that ends in the first 15 bytes, where a longer signature began in the segment before
  always_comb begin
    for (int s = 0; s < SEG_NUM; s++) begin
      first_end_low[s] = i_hit[s].found && i_hit[s].first_pos < POS_IDX_W'(CARRY_BYTES);
    end
  end

  cp_sop4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &(i_seg_valid & i_seg_sop));

  cp_five_results :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_push_num == CLOSE_NUM_W'(CLOSE_NUM));

  cp_close_oversize :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |close_oversize);

  cp_close_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |close_timeout);

  cp_close_bus_err :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |close_bus_err);

  cp_first_end_in_first_15 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |first_end_low);

  cp_commit_old_bank_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit_pending && i_bank_busy[!i_active_bank]);

  cp_result_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lost != '0);

  cp_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && i_bresp == 2'b10);

endmodule
