module gec_cover_ing
  import gec_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input ing_ev_t i_ev
);

  cp_sop4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev.frames_in == 3'd4);

  // room for some of the four frames but not all
  cp_sop4_queue_nearly_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ev.frames_in == 3'd4 && i_ev.bypass_qfull != '0 && i_ev.bypass_qfull != 3'd4);

  cp_bypass_age :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ev.bypass_age != '0);

endmodule
