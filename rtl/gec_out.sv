module gec_out
  import gec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lane results
    input lane_res_t [LANE_NUM-1:0] i_res,

    // released records
    input logic [SEG_NUM-1:0] i_rel_valid,
    input rec_t [SEG_NUM-1:0] i_rel_rec,

    // counter queues
    output logic       [LANE_NUM-1:0][CNT_PUSH_NUM-1:0] o_cnt_valid,
    output cnt_entry_t [LANE_NUM-1:0][CNT_PUSH_NUM-1:0] o_cnt_entry,

    // descriptor stream
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                   o_axis_tlast,

    // default action commands
    input  cmd_t                  i_cmd,
    // the default action entry is only the low two data words
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CMD_DATA_W-1:0] i_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_cmd_done,
    output logic [  ACTION_W-1:0] o_cmd_rdata,

    output out_ev_t o_ev
);

  localparam int PORT_NUM = SEG_NUM;
  localparam int NUM_W = $clog2(PORT_NUM + 1);
  localparam int SLOT_W = $clog2(PORT_NUM);
  localparam int PEND_COUNT_W = $clog2(PEND_DEPTH + 1);
  localparam int REC_COUNT_W = $clog2(REC_FIFO_DEPTH + 1);
  localparam int RES_COUNT_W = $clog2(RES_FIFO_DEPTH + 1);
  localparam int CNT_NUM_W = $clog2(CNT_PUSH_NUM + 1);
  localparam int SLOT_BYTES = DESC_W / 8;

  if (DESC_SLOTS != PORT_NUM || CNT_PUSH_NUM != PORT_NUM + 1) begin : g_bad_size
    $error("gec_out needs as many descriptor slots as release slots");
  end

  typedef struct packed {
    seq_t                       seq;
    logic                       rule_hit;
    rule_idx_t                  rule;
    action_t                    action;
    logic                       action_valid;
    exc_t                       exc;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    layer_off_t [STAGE_MAX-1:0] layer_off;
  } pend_t;

  typedef struct packed {
    seq_t    seq;
    handle_t handle;
    len_t    length;
    cause_e  cause;
    logic    mac_err;
    logic    oversize;
    action_t action;
  } out_rec_t;

  typedef struct packed {
    seq_t                       seq;
    logic                       rule_hit;
    rule_idx_t                  rule;
    exc_t                       exc;
    logic [LAYER_CNT_W-1:0]     layer_cnt;
    logic                       lane;
    layer_off_t [STAGE_MAX-1:0] layer_off;
  } out_res_t;

  localparam int PEND_W = $bits(pend_t);
  localparam int OUT_REC_W = $bits(out_rec_t);
  localparam int OUT_RES_W = $bits(out_res_t);

  // pending buffer
  logic       [   LANE_NUM-1:0][       NUM_W-1:0]             pend_push_num;
  logic       [   LANE_NUM-1:0][    PORT_NUM-1:0][PEND_W-1:0] pend_push_data;
  logic       [   LANE_NUM-1:0][       NUM_W-1:0]             pend_pop_num;
  logic       [   LANE_NUM-1:0][    PORT_NUM-1:0][PEND_W-1:0] pend_head_bits;
  pend_t      [   LANE_NUM-1:0][    PORT_NUM-1:0]             pend_head;
  logic       [   LANE_NUM-1:0][PEND_COUNT_W-1:0]             pend_count;
  logic       [   LANE_NUM-1:0][    PORT_NUM-1:0]             pend_room;

  // record and result fifos
  logic       [      NUM_W-1:0]                               rec_push_num;
  out_rec_t   [   PORT_NUM-1:0]                               rec_push_data;
  logic       [      NUM_W-1:0]                               rec_pop_num;
  logic       [   PORT_NUM-1:0][   OUT_REC_W-1:0]             rec_head_bits;
  out_rec_t   [   PORT_NUM-1:0]                               rec_head;
  logic       [REC_COUNT_W-1:0]                               rec_count;
  logic       [   PORT_NUM-1:0]                               rec_room;
  logic       [      NUM_W-1:0]                               res_push_num;
  out_res_t   [   PORT_NUM-1:0]                               res_push_data;
  logic       [      NUM_W-1:0]                               res_pop_num;
  logic       [   PORT_NUM-1:0][   OUT_RES_W-1:0]             res_head_bits;
  out_res_t   [   PORT_NUM-1:0]                               res_head;
  logic       [RES_COUNT_W-1:0]                               res_count;
  logic       [   PORT_NUM-1:0]                               res_room;

  // release position and tokens
  seq_t       [     PORT_NUM:0]                               rel_pos_r;
  seq_t       [     PORT_NUM:0]                               rel_pos_nxt;
  logic       [      NUM_W-1:0]                               rel_num;
  logic                                                       tok_pend_r;
  logic                                                       tok_pend_nxt;
  seq_t                                                       tok_dist_r;
  seq_t                                                       tok_dist_nxt;
  logic                                                       tok_in;
  logic       [     PORT_NUM:0]                               tok_at;
  logic                                                       tok_passed;
  logic                                                       tok_apply;
  logic                                                       tok_default;
  logic                                                       tok_counter;
  logic                                                       default_write;
  action_t                                                    default_new;
  action_t                                                    default_r;
  action_t                                                    default_nxt;
  logic                                                       cmd_done_r;
  logic                                                       cmd_done_nxt;
  logic       [   ACTION_W-1:0]                               cmd_rdata_r;
  logic       [   ACTION_W-1:0]                               cmd_rdata_nxt;

  // release decisions
  logic       [   PORT_NUM-1:0]                               rel_after;
  logic       [   PORT_NUM-1:0]                               rel_push;
  logic       [   PORT_NUM-1:0]                               rel_lost;
  logic       [   PORT_NUM-1:0]                               rel_disp;
  logic       [   PORT_NUM-1:0]                               rel_class;
  logic       [   PORT_NUM-1:0]                               rel_demoted;
  logic       [   PORT_NUM-1:0]                               rel_count_hit;
  logic       [   PORT_NUM-1:0]                               rel_cand;
  logic       [   PORT_NUM-1:0][      SLOT_W-1:0]             rel_res_slot;
  logic       [   PORT_NUM-1:0]                               rel_pend_avail;
  pend_t      [   PORT_NUM-1:0]                               rel_pend;

  // counter queues
  logic       [   LANE_NUM-1:0][    PORT_NUM-1:0]             cnt_hit_r;
  logic       [   LANE_NUM-1:0][    PORT_NUM-1:0]             cnt_hit_nxt;
  rule_idx_t  [   PORT_NUM-1:0]                               cnt_rule_r;
  rule_idx_t  [   PORT_NUM-1:0]                               cnt_rule_nxt;
  len_t       [   PORT_NUM-1:0]                               cnt_len_r;
  len_t       [   PORT_NUM-1:0]                               cnt_len_nxt;
  logic                                                       cnt_tok_r;
  logic                                                       cnt_tok_nxt;
  logic       [   PORT_NUM-1:0]                               cnt_after_r;
  logic       [   PORT_NUM-1:0]                               cnt_after_nxt;
  logic       [   LANE_NUM-1:0][CNT_PUSH_NUM-1:0]             cnt_valid_r;
  logic       [   LANE_NUM-1:0][CNT_PUSH_NUM-1:0]             cnt_valid_nxt;
  cnt_entry_t [   LANE_NUM-1:0][CNT_PUSH_NUM-1:0]             cnt_entry_r;
  cnt_entry_t [   LANE_NUM-1:0][CNT_PUSH_NUM-1:0]             cnt_entry_nxt;

  // stream register
  logic                                                       out_load;
  logic       [      NUM_W-1:0]                               out_avail;
  logic       [   PORT_NUM-1:0]                               out_slot_valid;
  logic       [   PORT_NUM-1:0]                               out_cls;
  logic       [      NUM_W-1:0]                               res_used;
  logic       [   PORT_NUM-1:0]                               out_join_avail;
  logic       [   PORT_NUM-1:0]                               out_join_match;
  desc_t      [ DESC_SLOTS-1:0]                               out_desc;
  logic                                                       tvalid_r;
  logic                                                       tvalid_nxt;
  desc_t      [ DESC_SLOTS-1:0]                               tdata_r;
  desc_t      [ DESC_SLOTS-1:0]                               tdata_nxt;
  logic       [AXIS_KEEP_W-1:0]                               tkeep_r;
  logic       [AXIS_KEEP_W-1:0]                               tkeep_nxt;
  logic       [      NUM_W-1:0]                               out_num_r;
  logic       [      NUM_W-1:0]                               out_num_nxt;

  // events
  out_ev_t                                                    ev_r;
  out_ev_t                                                    ev_nxt;

  // pending fifo per lane
  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_pend
    always_comb begin
      pend_t entry;
      entry.seq               = i_res[lane].meta.seq;
      entry.rule_hit          = i_res[lane].rule_hit;
      entry.rule              = i_res[lane].rule;
      entry.action            = i_res[lane].action;
      entry.action_valid      = i_res[lane].action_valid;
      entry.exc               = i_res[lane].meta.exc;
      entry.layer_cnt         = i_res[lane].meta.layer_cnt;
      entry.layer_off         = i_res[lane].meta.layer_off;
      pend_push_num[lane]     = NUM_W'(i_res[lane].meta.valid);
      pend_push_data[lane]    = '0;
      pend_push_data[lane][0] = entry;
      for (int k = 0; k < PORT_NUM; k++) begin
        pend_head[lane][k] = pend_t'(pend_head_bits[lane][k]);
      end
    end

    gec_out_fifo #(
        .DEPTH   (PEND_DEPTH),
        .WIDTH   (PEND_W),
        .PORT_NUM(PORT_NUM)
    ) u_pend (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push_num (pend_push_num[lane]),
        .i_push_data(pend_push_data[lane]),
        .i_pop_num  (pend_pop_num[lane]),
        .o_head     (pend_head_bits[lane]),
        .o_count    (pend_count[lane]),
        .o_room     (pend_room[lane])
    );
  end

  // token at its release position
  always_comb begin
    tok_in = i_res[0].meta.tok && !i_res[0].meta.valid &&
      (i_cmd.table_id == TBL_DEFAULT || i_cmd.table_id == TBL_COUNTER);
    rel_num = '0;
    for (int i = 0; i < PORT_NUM; i++) begin
      rel_num = rel_num + NUM_W'(i_rel_valid[i]);
    end

    // token in front of slot k, from the kept distance or by comparing a new
    // token with the release positions ahead, so that no subtraction sits in
    // front of the counter queue packing
    tok_passed = tok_pend_r && tok_dist_r[SEQ_W-1];
    for (int k = 0; k <= PORT_NUM; k++) begin
      tok_at[k] = (tok_pend_r && tok_dist_r == SEQ_W'(k)) ||
        (tok_in && i_res[0].meta.seq == rel_pos_r[k]);
    end
    tok_apply = tok_passed;
    for (int k = 0; k <= PORT_NUM; k++) begin
      if (tok_at[k] && NUM_W'(k) <= rel_num) begin
        tok_apply = 1'b1;
      end
    end
    for (int i = 0; i < PORT_NUM; i++) begin
      rel_after[i] = tok_passed;
      for (int k = 0; k <= i; k++) begin
        rel_after[i] = rel_after[i] || tok_at[k];
      end
    end

    tok_default   = i_cmd.table_id == TBL_DEFAULT;
    tok_counter   = i_cmd.table_id == TBL_COUNTER;
    default_write = tok_apply && tok_default && i_cmd.op == OP_WRITE;
    default_new   = action_t'(i_cmd_data[ACTION_W-1:0]);

    // a late token keeps a negative distance and is applied in the next cycle
    tok_pend_nxt  = (tok_pend_r || tok_in) && !tok_apply;
    tok_dist_nxt  = '0;
    for (int k = 0; k <= PORT_NUM; k++) begin
      seq_t distance;
      distance = tok_pend_r ? tok_dist_r - SEQ_W'(k) : i_res[0].meta.seq - rel_pos_r[k];
      tok_dist_nxt = tok_dist_nxt | ({SEQ_W{rel_num == NUM_W'(k)}} & distance);
    end
    rel_pos_nxt = '0;
    for (int k = 0; k <= PORT_NUM; k++) begin
      for (int n = 0; n <= PORT_NUM; n++) begin
        rel_pos_nxt[k] = rel_pos_nxt[k] | ({SEQ_W{rel_num == NUM_W'(n)}} & (rel_pos_r[k] + SEQ_W'(n)));
      end
    end
    default_nxt   = default_write ? default_new : default_r;
    cmd_done_nxt  = tok_apply && tok_default;
    cmd_rdata_nxt = default_nxt;
  end

  // release outcome in sequence order, each slot from counts of the slots
  // before it, so that no decision waits for the one in front
  always_comb begin
    for (int i = 0; i < PORT_NUM; i++) begin
      rel_push[i] = i_rel_valid[i] && rec_room[i];
      rel_lost[i] = i_rel_valid[i] && !rel_push[i];
      rel_disp[i] = i_rel_valid[i] && i_rel_rec[i].dispatched;
      rel_cand[i] = rel_push[i] && i_rel_rec[i].dispatched;
    end

    // classified records are a prefix of the pushed dispatched ones
    for (int i = 0; i < PORT_NUM; i++) begin
      logic [NUM_W-1:0] cand_before;
      logic [NUM_W-1:0] lane_before;
      cand_before = '0;
      lane_before = '0;
      for (int j = 0; j < i; j++) begin
        cand_before = cand_before + NUM_W'(rel_cand[j]);
        lane_before = lane_before + NUM_W'(rel_disp[j] && i_rel_rec[j].lane == i_rel_rec[i].lane);
      end
      rel_res_slot[i] = cand_before[SLOT_W-1:0];
      rel_pend[i] = pend_head[i_rel_rec[i].lane][lane_before[SLOT_W-1:0]];
      rel_pend_avail[i] = PEND_COUNT_W'(lane_before) < pend_count[i_rel_rec[i].lane];
      rel_class[i] = rel_cand[i] && res_room[cand_before[SLOT_W-1:0]];
      rel_demoted[i] = rel_cand[i] && !rel_class[i];
      rel_count_hit[i] = rel_class[i] && rel_pend[i].rule_hit;
    end

    rec_push_data = '0;
    for (int i = 0; i < PORT_NUM; i++) begin
      action_t slot_default;
      slot_default = (default_write && rel_after[i]) ? default_new : default_r;
      rec_push_data[i].seq = i_rel_rec[i].seq;
      rec_push_data[i].handle = i_rel_rec[i].handle;
      rec_push_data[i].length = i_rel_rec[i].length;
      rec_push_data[i].mac_err = i_rel_rec[i].mac_err;
      rec_push_data[i].oversize = i_rel_rec[i].oversize;
      if (rel_class[i]) begin
        rec_push_data[i].cause = CAUSE_NONE;
      end else if (i_rel_rec[i].dispatched) begin
        rec_push_data[i].cause = CAUSE_DEMOTED;
      end else begin
        rec_push_data[i].cause = i_rel_rec[i].cause;
      end
      if (rel_count_hit[i] && rel_pend[i].action_valid) begin
        rec_push_data[i].action = rel_pend[i].action;
      end else begin
        rec_push_data[i].action = slot_default;
      end
    end

    // result slot r takes the classified record whose slot number is r
    res_push_data = '0;
    for (int r = 0; r < PORT_NUM; r++) begin
      for (int i = r; i < PORT_NUM; i++) begin
        if (rel_class[i] && rel_res_slot[i] == SLOT_W'(r)) begin
          res_push_data[r].seq       = res_push_data[r].seq | rel_pend[i].seq;
          res_push_data[r].rule_hit  = res_push_data[r].rule_hit | rel_pend[i].rule_hit;
          res_push_data[r].rule      = res_push_data[r].rule | rel_pend[i].rule;
          res_push_data[r].exc       = res_push_data[r].exc | rel_pend[i].exc;
          res_push_data[r].layer_cnt = res_push_data[r].layer_cnt | rel_pend[i].layer_cnt;
          res_push_data[r].lane      = res_push_data[r].lane | i_rel_rec[i].lane;
          res_push_data[r].layer_off = res_push_data[r].layer_off | rel_pend[i].layer_off;
        end
      end
    end

    rec_push_num = '0;
    res_push_num = '0;
    pend_pop_num = '0;
    for (int i = 0; i < PORT_NUM; i++) begin
      rec_push_num = rec_push_num + NUM_W'(rel_push[i]);
      res_push_num = res_push_num + NUM_W'(rel_class[i]);
      for (int lane = 0; lane < LANE_NUM; lane++) begin
        pend_pop_num[lane] = pend_pop_num[lane] +
          NUM_W'(rel_disp[i] && i_rel_rec[i].lane == 1'(lane));
      end
    end
  end

  // counter updates, registered per release slot
  always_comb begin
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      for (int i = 0; i < PORT_NUM; i++) begin
        cnt_hit_nxt[lane][i] = rel_count_hit[i] && i_rel_rec[i].lane == 1'(lane);
      end
    end
    for (int i = 0; i < PORT_NUM; i++) begin
      cnt_rule_nxt[i] = rel_pend[i].rule;
      cnt_len_nxt[i]  = i_rel_rec[i].length;
    end
    cnt_tok_nxt   = tok_apply && tok_counter;
    cnt_after_nxt = rel_after;
  end

  // packed per lane in release order with the token at its place
  always_comb begin
    cnt_valid_nxt = '0;
    cnt_entry_nxt = '0;
    for (int lane = 0; lane < LANE_NUM; lane++) begin
      logic [PORT_NUM-1:0][CNT_NUM_W-1:0] pos;
      logic [CNT_NUM_W-1:0] seen;
      logic [CNT_NUM_W-1:0] tok_pos;
      seen = '0;
      tok_pos = '0;
      for (int i = 0; i < PORT_NUM; i++) begin
        pos[i] = seen + CNT_NUM_W'(cnt_tok_r && cnt_after_r[i]);
        seen = seen + CNT_NUM_W'(cnt_hit_r[lane][i]);
        tok_pos = tok_pos + CNT_NUM_W'(cnt_hit_r[lane][i] && !cnt_after_r[i]);
      end
      for (int p = 0; p < CNT_PUSH_NUM; p++) begin
        if (cnt_tok_r && tok_pos == CNT_NUM_W'(p)) begin
          cnt_valid_nxt[lane][p]     = 1'b1;
          cnt_entry_nxt[lane][p].tok = 1'b1;
        end
        for (int i = 0; i < PORT_NUM; i++) begin
          if (cnt_hit_r[lane][i] && pos[i] == CNT_NUM_W'(p)) begin
            cnt_valid_nxt[lane][p]        = 1'b1;
            cnt_entry_nxt[lane][p].rule   = cnt_entry_nxt[lane][p].rule | cnt_rule_r[i];
            cnt_entry_nxt[lane][p].length = cnt_entry_nxt[lane][p].length | cnt_len_r[i];
          end
        end
      end
    end
  end

  // record and result fifos
  gec_out_rec #(
      .DEPTH   (REC_RAM_DEPTH),
      .WIDTH   (OUT_REC_W),
      .PUSH_NUM(PORT_NUM),
      .POP_NUM (PORT_NUM),
      .BANK_NUM(PORT_NUM)
  ) u_rec_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push_num (rec_push_num),
      .i_push_data(rec_push_data),
      .i_pop_num  (rec_pop_num),
      .o_head     (rec_head_bits),
      .o_count    (rec_count),
      .o_room     (rec_room)
  );

  gec_out_fifo #(
      .DEPTH   (RES_FIFO_DEPTH),
      .WIDTH   (OUT_RES_W),
      .PORT_NUM(PORT_NUM)
  ) u_res_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push_num (res_push_num),
      .i_push_data(res_push_data),
      .i_pop_num  (res_pop_num),
      .o_head     (res_head_bits),
      .o_count    (res_count),
      .o_room     (res_room)
  );

  // beat assembly from the fifo heads
  always_comb begin
    out_load  = !tvalid_r || i_axis_tready;
    out_avail = (rec_count < REC_COUNT_W'(PORT_NUM)) ? NUM_W'(rec_count) : NUM_W'(PORT_NUM);
    out_desc  = '0;
    tkeep_nxt = '0;
    for (int j = 0; j < PORT_NUM; j++) begin
      rec_head[j] = out_rec_t'(rec_head_bits[j]);
      res_head[j] = out_res_t'(res_head_bits[j]);
      out_slot_valid[j] = NUM_W'(j) < out_avail;
      out_cls[j] = out_slot_valid[j] && rec_head[j].cause == CAUSE_NONE;
    end

    // a classified slot joins the result after those of the slots before it
    res_used = '0;
    for (int j = 0; j < PORT_NUM; j++) begin
      out_rec_t rec;
      out_res_t res;
      logic [NUM_W-1:0] cls_before;
      cls_before = '0;
      for (int i = 0; i < j; i++) begin
        cls_before = cls_before + NUM_W'(out_cls[i]);
      end
      res_used = res_used + NUM_W'(out_cls[j]);
      rec = rec_head[j];
      res = res_head[cls_before[SLOT_W-1:0]];
      out_join_avail[j] = RES_COUNT_W'(cls_before) < res_count;
      out_join_match[j] = res.seq == rec.seq;

      out_desc[j].handle = rec.handle;
      out_desc[j].seq = rec.seq;
      out_desc[j].length = rec.length;
      out_desc[j].classified = out_cls[j];
      out_desc[j].cause = rec.cause;
      out_desc[j].mac_err = rec.mac_err;
      out_desc[j].oversize = rec.oversize;
      out_desc[j].action = rec.action;
      if (out_cls[j]) begin
        out_desc[j].rule_hit = res.rule_hit;
        out_desc[j].rule = res.rule_hit ? res.rule : '0;
        out_desc[j].exc = res.exc;
        out_desc[j].layer_cnt = res.layer_cnt;
        out_desc[j].lane = res.lane;
        out_desc[j].layer_off = res.layer_off;
      end
      if (out_slot_valid[j]) begin
        tkeep_nxt[j*SLOT_BYTES+:SLOT_BYTES] = '1;
      end
    end

    rec_pop_num = out_load ? out_avail : '0;
    res_pop_num = out_load ? res_used : '0;
    tvalid_nxt  = out_load ? (out_avail != '0) : tvalid_r;
    tdata_nxt   = out_load ? out_desc : tdata_r;
    if (!out_load) begin
      tkeep_nxt = tkeep_r;
    end
    out_num_nxt = out_load ? out_avail : out_num_r;
  end

  // events
  always_comb begin
    ev_nxt = '0;
    ev_nxt.desc_out = (tvalid_r && i_axis_tready) ? out_num_r : '0;
    for (int i = 0; i < PORT_NUM; i++) begin
      ev_nxt.classified = ev_nxt.classified + 3'(rel_class[i]);
      ev_nxt.no_rule = ev_nxt.no_rule + 3'(rel_class[i] && !rel_pend[i].rule_hit);
      ev_nxt.demoted = ev_nxt.demoted + 3'(rel_demoted[i]);
      ev_nxt.lost = ev_nxt.lost + 3'(rel_lost[i]);
      ev_nxt.exc_overrun = ev_nxt.exc_overrun + 3'(rel_class[i] && rel_pend[i].exc.overrun);
      ev_nxt.exc_trunc = ev_nxt.exc_trunc + 3'(rel_class[i] && rel_pend[i].exc.trunc);
      ev_nxt.exc_zero = ev_nxt.exc_zero + 3'(rel_class[i] && rel_pend[i].exc.zero_len);
      ev_nxt.exc_layers = ev_nxt.exc_layers + 3'(rel_class[i] && rel_pend[i].exc.layers);
      ev_nxt.mac_err = ev_nxt.mac_err + 3'(i_rel_valid[i] && i_rel_rec[i].mac_err);
      ev_nxt.oversize = ev_nxt.oversize + 3'(i_rel_valid[i] && i_rel_rec[i].oversize);
    end
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= PORT_NUM; k++) begin
        rel_pos_r[k] <= SEQ_W'(k);
      end
      tok_pend_r  <= 1'b0;
      tok_dist_r  <= '0;
      default_r   <= '0;
      cmd_done_r  <= 1'b0;
      cmd_rdata_r <= '0;
      cnt_hit_r   <= '0;
      cnt_tok_r   <= 1'b0;
      cnt_after_r <= '0;
      cnt_valid_r <= '0;
      tvalid_r    <= 1'b0;
      tkeep_r     <= '0;
      out_num_r   <= '0;
      ev_r        <= '0;
    end else begin
      rel_pos_r   <= rel_pos_nxt;
      tok_pend_r  <= tok_pend_nxt;
      tok_dist_r  <= tok_dist_nxt;
      default_r   <= default_nxt;
      cmd_done_r  <= cmd_done_nxt;
      cmd_rdata_r <= cmd_rdata_nxt;
      cnt_hit_r   <= cnt_hit_nxt;
      cnt_tok_r   <= cnt_tok_nxt;
      cnt_after_r <= cnt_after_nxt;
      cnt_valid_r <= cnt_valid_nxt;
      tvalid_r    <= tvalid_nxt;
      tkeep_r     <= tkeep_nxt;
      out_num_r   <= out_num_nxt;
      ev_r        <= ev_nxt;
    end
  end

  // data registers
  always_ff @(posedge i_clk) begin
    tdata_r     <= tdata_nxt;
    cnt_rule_r  <= cnt_rule_nxt;
    cnt_len_r   <= cnt_len_nxt;
    cnt_entry_r <= cnt_entry_nxt;
  end

  assign o_cnt_valid   = cnt_valid_r;
  assign o_cnt_entry   = cnt_entry_r;
  // gated so that no beat is offered in the first cycle of reset either
  assign o_axis_tvalid = tvalid_r && i_rst_n;
  assign o_axis_tdata  = tdata_r;
  assign o_axis_tkeep  = tkeep_r;
  assign o_axis_tlast  = 1'b1;
  assign o_cmd_done    = cmd_done_r;
  assign o_cmd_rdata   = cmd_rdata_r;
  assign o_ev          = ev_r;

`ifndef SYNTHESIS
  // release order
  a_rel_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rel_valid & (i_rel_valid + 1'b1)) == '0);

  for (genvar i = 0; i < PORT_NUM; i++) begin : g_rel_check
    a_rel_seq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[i] |-> i_rel_rec[i].seq == rel_pos_r[i]);

    a_rel_cause :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_valid[i] |-> i_rel_rec[i].dispatched == (i_rel_rec[i].cause == CAUSE_NONE));

    // every dispatched record meets its own lane result
    a_pend_join :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rel_disp[i] |-> rel_pend_avail[i] &&
        rel_pend[i].seq == i_rel_rec[i].seq);

    a_stream_join :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_load && out_cls[i] |->
        out_join_avail[i] && out_join_match[i]);
  end

  a_rec_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (REC_COUNT_W + 1)'(rec_count) + (REC_COUNT_W + 1)'(rec_push_num)
      <= (REC_COUNT_W + 1)'(REC_FIFO_DEPTH));

  // the register takes the oldest records there were at the start of the cycle
  a_out_load_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_load |-> rec_pop_num == ((rec_count < REC_COUNT_W'(PORT_NUM)) ?
      NUM_W'(rec_count) : NUM_W'(PORT_NUM)));

  a_res_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (RES_COUNT_W + 1)'(res_count) + (RES_COUNT_W + 1)'(res_push_num)
      <= (RES_COUNT_W + 1)'(RES_FIFO_DEPTH));

  // tokens
  a_tok_both_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res[0].meta.tok == i_res[LANE_NUM-1].meta.tok);

  a_tok_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tok_pend_r && tok_in));

  a_tok_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_pend_r |-> $stable(
      i_cmd
  ) && $stable(
      i_cmd_data[ACTION_W-1:0]
  ));

  for (genvar lane = 0; lane < LANE_NUM; lane++) begin : g_lane_check
    a_res_not_tok :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_res[lane].meta.valid && i_res[lane].meta.tok));

    // results wait at most 24 cycles, far from the buffer depth
    a_pend_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res[lane].meta.valid |-> pend_room[lane][0]);

    a_cnt_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cnt_valid[lane] & (o_cnt_valid[lane] + 1'b1)) == '0);
  end

  // axi4-stream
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

  a_axis_num :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axis_tvalid == (out_num_r != '0));
`endif

endmodule
