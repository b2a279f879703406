module gec_ptb_port
  import gec_pkg::*;
#(
    parameter int JT_NUM = JT_MAX
) (
    input logic i_clk,

    // tables and pending entry
    input jump_t  [    JT_NUM-1:0] i_jump_entry,
    input ucode_t [    UC_MAX-1:0] i_ucode_entry,
    input jump_t                   i_shadow_jump,
    input ucode_t                  i_shadow_ucode,
    input logic   [    JT_NUM-1:0] i_pend_jump_hot,
    input logic   [TBL_ADDR_W-1:0] i_pend_addr,
    input logic                    i_ucode_pass,
    input logic                    i_jump_pass,

    // microcode read
    input  uc_idx_t i_uc_idx,
    output ucode_t  o_uc_word,

    // jump lookup
    input  logic    [JT_KEY_W-1:0] i_jt_key,
    output logic                   o_jt_hit,
    output uc_idx_t                o_jt_next
);

  localparam int SELECT_LEVELS = $clog2(JT_NUM);
  localparam int SELECT_NUM = 2 ** SELECT_LEVELS;

  logic    [    JT_NUM-1:0] match;
  logic    [    JT_NUM-1:0] match_r;
  logic                     jump_pass_r;
  logic    [SELECT_NUM-1:0] tree_hit;
  uc_idx_t [SELECT_NUM-1:0] tree_next;
  logic    [SELECT_NUM-1:0] tree_pend;

  // microcode read
  always_comb begin
    o_uc_word = i_ucode_entry[i_uc_idx];
    if (i_ucode_pass && (i_pend_addr == TBL_ADDR_W'(i_uc_idx))) begin
      o_uc_word = i_shadow_ucode;
    end
  end

  // jump compare
  always_comb begin
    for (int e = 0; e < JT_NUM; e++) begin
      if (i_jump_pass && i_pend_jump_hot[e]) begin
        match[e] = jump_match(i_shadow_jump.valid, i_shadow_jump.key, i_shadow_jump.mask, i_jt_key);
      end else begin
        match[e] =
            jump_match(i_jump_entry[e].valid, i_jump_entry[e].key, i_jump_entry[e].mask, i_jt_key);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    match_r     <= match;
    jump_pass_r <= i_jump_pass;
  end

  // lowest matching entry, pairwise tree reduced in place
  always_comb begin
    tree_hit  = '0;
    tree_next = '0;
    tree_pend = '0;
    for (int e = 0; e < JT_NUM; e++) begin
      tree_hit[e]  = match_r[e];
      tree_next[e] = i_jump_entry[e].next;
      tree_pend[e] = i_pend_jump_hot[e];
    end
    for (int level = 0; level < SELECT_LEVELS; level++) begin
      for (int n = 0; n < (SELECT_NUM >> (level + 1)); n++) begin
        tree_next[n] = tree_hit[2*n] ? tree_next[2*n] : tree_next[2*n+1];
        tree_pend[n] = tree_hit[2*n] ? tree_pend[2*n] : tree_pend[2*n+1];
        tree_hit[n]  = tree_hit[2*n] || tree_hit[2*n+1];
      end
    end
  end

  assign o_jt_hit  = tree_hit[0];
  assign o_jt_next = (jump_pass_r && tree_pend[0]) ? i_shadow_jump.next : tree_next[0];

  function automatic logic jump_match(input logic valid, input logic [JT_KEY_W-1:0] value,
                                      input logic [JT_KEY_W-1:0] mask,
                                      input logic [JT_KEY_W-1:0] key);
    jump_match = valid && (((key ^ value) & mask) == '0);
  endfunction

`ifndef SYNTHESIS
  // at most one entry is pending
  assert property (@(posedge i_clk) $onehot0(i_pend_jump_hot))
  else $error("gec_ptb_port: more than one pending jump entry");
`endif

endmodule
