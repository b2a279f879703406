module gec_cover_prs
  import gec_pkg::*;
#(
    parameter int STAGE_NUM = STAGE_MAX,
    // parse states of the standard program (dv/tests/cases/std_program.py)
    parameter logic [STATE_W-1:0] MPLS_STATE = 8'd2,
    parameter logic [STATE_W-1:0] IP_STATE = 8'd3
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input lane_in_t                                 i_in,
    input ucode_t     [STAGE_NUM-1:0]               i_uc_word,
    input logic       [STAGE_NUM-1:0][JT_KEY_W-1:0] i_jt_key,
    input lane_meta_t                               i_meta
);

  // stage s takes a frame 3 s cycles after the lane input and shows its key one cycle later
  localparam int DELAY_NUM = 3 * STAGE_NUM + 1;

  logic       [DELAY_NUM-1:0]      run_r;
  logic       [STAGE_NUM-1:0]      key_run;
  logic       [STAGE_NUM-1:0]      ext_word_r;
  logic       [STAGE_NUM-1:0]      label_word_r;
  logic       [STAGE_NUM-1:0]      ext_key;
  logic       [STAGE_NUM-1:0]      label_key;
  logic       [STAGE_NUM-1:0]      bottom_key;
  logic       [STAGE_NUM-1:0][2:0] ext_key_r;
  logic       [STAGE_NUM-1:0][2:0] label_key_r;
  logic                            ext_chain;
  logic                            mpls_bottom;
  layer_off_t                      last_off;

  always_comb begin
    for (int s = 0; s < STAGE_NUM; s++) begin
      logic [STATE_W-1:0] state;
      logic [        7:0] value_hi;
      logic [        7:0] value_lo;
      {state, value_hi, value_lo} = i_jt_key[s];
      key_run[s] = run_r[3*s];

      // next header of an ipv6 extension: hop-by-hop, routing, fragment, ah, destination
      ext_key[s] = key_run[s] && ext_word_r[s] && state == IP_STATE && value_hi == '0 &&
          (value_lo == 8'd0 || value_lo == 8'd43 || value_lo == 8'd44 ||
           value_lo == 8'd51 || value_lo == 8'd60);

      // bottom-of-stack bit in the high key byte
      label_key[s] = key_run[s] && label_word_r[s] && state == MPLS_STATE && !value_hi[0];
      bottom_key[s] = key_run[s] && label_word_r[s] && state == MPLS_STATE && value_hi[0];
    end
  end

  // two extension headers in a row, and a label stack that ends on bottom of stack
  always_comb begin
    ext_chain   = 1'b0;
    mpls_bottom = 1'b0;
    for (int s = 1; s < STAGE_NUM; s++) begin
      ext_chain   = ext_chain || (ext_key_r[s-1][2] && ext_key[s]);
      mpls_bottom = mpls_bottom || (label_key_r[s-1][2] && bottom_key[s]);
    end
  end

  always_comb begin
    last_off = '0;
    for (int k = 0; k < STAGE_MAX; k++) begin
      if (32'(i_meta.layer_cnt) == k + 1) begin
        last_off = i_meta.layer_off[k];
      end
    end
  end

  // key bytes of the standard program, an ip next header or a label's bottom bit and nibble
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGE_NUM; s++) begin
      ext_word_r[s] <= i_uc_word[s].state == IP_STATE && i_uc_word[s].key_mask_hi == 8'h00 &&
          i_uc_word[s].key_mask_lo == 8'hFF;
      label_word_r[s] <= i_uc_word[s].state == MPLS_STATE &&
          i_uc_word[s].key_mask_hi == 8'h01 && i_uc_word[s].key_mask_lo == 8'hF0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= '0;
      ext_key_r   <= '0;
      label_key_r <= '0;
    end else begin
      run_r <= {run_r[DELAY_NUM-2:0], i_in.valid};
      for (int s = 0; s < STAGE_NUM; s++) begin
        ext_key_r[s]   <= {ext_key_r[s][1:0], ext_key[s]};
        label_key_r[s] <= {label_key_r[s][1:0], label_key[s]};
      end
    end
  end

  cp_exc_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid && i_meta.exc.overrun);

  cp_exc_trunc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid && i_meta.exc.trunc);

  cp_exc_zero_len :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid && i_meta.exc.zero_len);

  cp_exc_layers :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_meta.valid && i_meta.exc.layers);

  // A layer that starts at or below byte 192 has its whole view, key and
  // length inside the window, so its overrun comes from the header end or a field.
  cp_header_crosses_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_meta.valid && i_meta.exc.overrun && i_meta.layer_cnt != '0 &&
        32'(last_off) <= WIN_BYTES - VIEW_BYTES);

  cp_ipv6_ext_chain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ext_chain);

  cp_mpls_bottom_of_stack :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mpls_bottom);

endmodule
