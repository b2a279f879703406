// lint cannot follow class members or narrow uses of int arguments,
// and the package holds classes named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
package gec_env_pkg;
  import gec_pkg::*;

  localparam int MODEL_LAG = 24;
  localparam int AGE_MAX = 26;
  localparam int READY_MIN = 3;
  localparam int RELEASE_AT = 70;
  localparam int ERR_PRINT_MAX = 20;

  // output queue capacities
  localparam int REC_QUEUE_CAP = 1032;
  localparam int RES_QUEUE_CAP = 64;

  // every port in one cycle
  typedef struct packed {
    logic                             rst_n;
    logic [SEG_NUM-1:0]               seg_valid;
    logic [SEG_NUM-1:0][SEG_W-1:0]    seg_data;
    logic [SEG_NUM-1:0]               seg_sop;
    logic [SEG_NUM-1:0]               seg_eop;
    logic [SEG_NUM-1:0][EMPTY_W-1:0]  seg_empty;
    logic [SEG_NUM-1:0]               seg_err;
    logic [SEG_NUM-1:0][HANDLE_W-1:0] seg_handle;
    logic                             tvalid;
    logic                             tready;
    logic [AXIS_DATA_W-1:0]           tdata;
    logic [AXIS_KEEP_W-1:0]           tkeep;
    logic                             tlast;
    logic                             awvalid;
    logic                             awready;
    logic [AXIL_ADDR_W-1:0]           awaddr;
    logic                             wvalid;
    logic                             wready;
    logic [AXIL_DATA_W-1:0]           wdata;
    logic [AXIL_DATA_W/8-1:0]         wstrb;
    logic                             bvalid;
    logic                             bready;
    logic [1:0]                       bresp;
    logic                             arvalid;
    logic                             arready;
    logic [AXIL_ADDR_W-1:0]           araddr;
    logic                             rvalid;
    logic                             rready;
    logic [AXIL_DATA_W-1:0]           rdata;
    logic [1:0]                       rresp;
    logic                             irq;
  } port_t;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_CMD = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_DATA = 12'h100;
  localparam logic [11:0] REG_RDATA = 12'h200;
  localparam logic [11:0] REG_STAT = 12'h300;

  // table ids and ops as integers
  localparam int T_START = int'(TBL_START);
  localparam int T_JUMP = int'(TBL_JUMP);
  localparam int T_UCODE = int'(TBL_UCODE);
  localparam int T_CRIT = int'(TBL_CRIT);
  localparam int T_RULE = int'(TBL_RULE);
  localparam int T_ACTION = int'(TBL_ACTION);
  localparam int T_DEFAULT = int'(TBL_DEFAULT);
  localparam int T_COUNTER = int'(TBL_COUNTER);
  localparam int O_READ = int'(OP_READ);
  localparam int O_WRITE = int'(OP_WRITE);
  localparam int O_READ_CLEAR = int'(OP_READ_CLEAR);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  function automatic int table_words(int table_id);
    case (table_id)
      T_START: return 1;
      T_JUMP: return (JUMP_W + 31) / 32;
      T_UCODE: return (UCODE_W + 31) / 32;
      T_CRIT: return (CRIT_W + 31) / 32;
      T_RULE: return (RULE_W + 31) / 32;
      T_ACTION: return 3;
      T_DEFAULT: return 2;
      T_COUNTER: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic logic [31:0] cmd_word(int table_id, int op, int addr);
    return {12'd0, addr[11:0], 2'd0, op[1:0], table_id[3:0]};
  endfunction

  // frame state as the model sees it
  class gec_frame;
    int                           seq;
    logic         [ HANDLE_W-1:0] handle;
    byte unsigned                 win        [WIN_BYTES];
    int                           nbytes;
    bit                           ended;
    bit                           longer;
    int                           cap                     = -1;
    bit                           mac_err;
    int                           sop_cyc;
    int                           t                       = -1;
    int                           last_cyc;
    bit                           dispatched;
    cause_e                       cause                   = CAUSE_NONE;
    int                           lane;
    bit                           rule_hit;
    int                           rule;
    exc_t                         exc;
    int                           layer_cnt;
    layer_off_t   [STAGE_MAX-1:0] layer_off;
    bit                           act_valid;
    action_t                      act;
  endclass

  // accepted table command
  class gec_cmd;
    int                    table_id;
    int                    op;
    int                    addr;
    logic [CMD_DATA_W-1:0] data;
    int                    acc_cyc;
    int                    pos;
  endclass

  // host write seen on the ports
  class gec_axil_wr;
    int                     cyc;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [           31:0] data;
    logic [            3:0] strb;
    int                     resp  = -1;
  endclass

  // expected descriptor waiting in the output path
  class gec_exp;
    desc_t desc;
    int    t;
    bit    classified;
  endclass

  class gec_model;
    int stage_num;
    int jt_num;
    int uc_num;
    int crit_per_bank;
    int rule_num;
    int hq_num;
    string name = "model";

    // tables
    uc_idx_t start_idx;
    jump_t jt[JT_MAX];
    ucode_t uc[UC_MAX];
    crit_t crit[CRIT_MAX];
    rule_t rules[RULE_MAX];
    logic [ACTION_W:0] act[RULE_MAX];
    action_t dflt;
    logic [PKT_CNT_W-1:0] cnt_pkts[RULE_MAX];
    logic [BYTE_CNT_W-1:0] cnt_bytes[RULE_MAX];
    logic [31:0] data_buf[CMD_DATA_WORDS];
    logic [STAT_W-1:0] stats[STAT_NUM];
    logic [IRQ_NUM-1:0] irq_status;
    // every event since reset, statistics clears left out, per cycle
    logic [STAT_W-1:0] stats_cleared[STAT_NUM];
    logic [STAT_W-1:0] total_ring[256][STAT_NUM];
    int last_clear_cyc;
    logic [IRQ_NUM-1:0] irq_enable;

    // results of table commands, in completion order
    logic [CMD_DATA_W-1:0] cmd_rdata[$];
    int cmd_done;
    int cmd_accepted;
    int cmd_refused;

    // time and frames
    int cyc;
    int real_cyc;
    bit in_reset = 1;
    int next_seq;
    int rel_seq;
    bit rel_full;
    gec_frame frames[int];
    gec_frame open_f;
    gec_frame sop_prev[$];
    gec_frame sop_cur[$];
    gec_frame hq[$];
    gec_cmd ptoks[$];
    gec_cmd rtoks[$];

    // output path
    gec_exp recq[$];
    int recq_peak;
    int res_count;
    gec_exp out_reg[$];
    bit out_valid;
    int rec_popped;
    int res_popped;

    // host monitor, real time
    port_t hist[$];
    gec_axil_wr wr_q[$];
    gec_axil_wr wr_open[$];
    bit aw_seen;
    bit w_seen;
    logic [AXIL_ADDR_W-1:0] aw_addr;
    logic [31:0] w_data;
    logic [3:0] w_strb;

    // checking
    int errors;
    int descs_seen;
    int frames_released;
    int frames_lost;
    int frames_classified;
    int frames_rule;
    int lat_min = 1 << 30;
    int lat_max;
    int latency_checked;
    logic [HANDLE_W-1:0] drop_handles[$];
    logic [HANDLE_W-1:0] lost_handles[$];
    int lost_seqs[$];
    logic [HANDLE_W-1:0] taken_handles[$];
    int rule_seen[int];
    bit log_rules;
    bit trace;
    int rule_log[int];

    function new(int stages, int jump_entries, int ucode_words, int crit_bank_entries,
                 int rules_built, int queue_entries);
      stage_num = stages;
      jt_num = jump_entries;
      uc_num = ucode_words;
      crit_per_bank = crit_bank_entries;
      rule_num = rules_built;
      hq_num = queue_entries;
      clear_all();
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= ERR_PRINT_MAX) $display("[%0d] ERROR %s: %s", cyc, name, msg);
      if (errors == ERR_PRINT_MAX) $display("[%0d] further errors not printed", cyc);
    endfunction

    function int table_size(int table_id);
      case (table_id)
        T_START: return 1;
        T_JUMP: return jt_num;
        T_UCODE: return uc_num;
        T_CRIT: return CRIT_MAX;
        T_RULE: return rule_num;
        T_ACTION: return RULE_MAX;
        T_DEFAULT: return 1;
        T_COUNTER: return RULE_MAX;
        default: return 0;
      endcase
    endfunction

    function void clear_tables();
      start_idx = '0;
      foreach (jt[i]) jt[i] = '0;
      foreach (uc[i]) uc[i] = '0;
      foreach (crit[i]) crit[i] = '0;
      foreach (rules[i]) rules[i] = '0;
      foreach (act[i]) act[i] = '0;
      dflt = '0;
      foreach (cnt_pkts[i]) cnt_pkts[i] = '0;
      foreach (cnt_bytes[i]) cnt_bytes[i] = '0;
      foreach (data_buf[i]) data_buf[i] = '0;
      foreach (stats[i]) stats[i] = '0;
      irq_status = '0;
      irq_enable = '0;
      foreach (stats_cleared[i]) stats_cleared[i] = '0;
    endfunction

    function void clear_all();
      clear_tables();
      foreach (frames[s]) drop_handles.push_back(frames[s].handle);
      foreach (recq[i]) drop_handles.push_back(recq[i].desc.handle);
      foreach (out_reg[i]) drop_handles.push_back(out_reg[i].desc.handle);
      frames.delete();
      open_f = null;
      sop_prev.delete();
      sop_cur.delete();
      hq.delete();
      ptoks.delete();
      rtoks.delete();
      recq.delete();
      out_reg.delete();
      out_valid = 0;
      res_count = 0;
      next_seq  = 0;
      rel_seq   = 0;
      rel_full  = 0;
    endfunction

    // real-time entry point, once per cycle
    function void observe(port_t p);
      real_cyc++;
      monitor_axil(p);
      hist.push_back(p);
      if (hist.size() > MODEL_LAG) process(hist.pop_front());
    endfunction

    // the outputs that i_rst_n gates, read again after the reset input of the cycle settled
    function void settle_outputs(port_t p);
      int last = hist.size() - 1;
      if (last < 0) return;
      hist[last].tvalid  = p.tvalid;
      hist[last].awready = p.awready;
      hist[last].wready  = p.wready;
      hist[last].arready = p.arready;
      hist[last].bvalid  = p.bvalid;
      hist[last].rvalid  = p.rvalid;
      hist[last].irq     = p.irq;
    endfunction

    function void flush();
      while (hist.size() > 0) process(hist.pop_front());
    endfunction

    function void monitor_axil(port_t p);
      if (!p.rst_n) begin
        aw_seen = 0;
        w_seen  = 0;
        foreach (wr_open[i]) wr_open[i].resp = -2;
        wr_open.delete();
        return;
      end
      if (p.bvalid && p.bready) begin
        if (wr_open.size() == 0) begin
          error("write response without a write");
        end else begin
          gec_axil_wr w = wr_open.pop_front();
          w.resp = int'(p.bresp);
        end
      end
      if (p.awvalid && p.awready) begin
        aw_seen = 1;
        aw_addr = p.awaddr;
      end
      if (p.wvalid && p.wready) begin
        w_seen = 1;
        w_data = p.wdata;
        w_strb = p.wstrb;
      end
      if (aw_seen && w_seen) begin
        gec_axil_wr w = new();
        w.cyc  = real_cyc;
        w.addr = aw_addr;
        w.data = w_data;
        w.strb = w_strb;
        wr_q.push_back(w);
        wr_open.push_back(w);
        aw_seen = 0;
        w_seen  = 0;
      end
    endfunction

    // one cycle of the block, MODEL_LAG cycles behind the ports
    function void process(port_t p);
      cyc++;
      if (!p.rst_n) begin
        check_reset_outputs(p);
        if (!in_reset) clear_all();
        for (int k = 0; k < SEG_NUM; k++)
        if (p.seg_valid[k] && p.seg_sop[k]) drop_handles.push_back(p.seg_handle[k]);
        while (wr_q.size() > 0 && wr_q[0].cyc <= cyc) void'(wr_q.pop_front());
        in_reset = 1;
        return;
      end
      in_reset   = 0;

      rec_popped = 0;
      res_popped = 0;
      output_step(p);
      allocate();
      dispatch();
      ingress(p);
      capture_limit();
      host_writes();
      release_step();
      sop_prev = sop_cur;
      sop_cur  = {};
      foreach (stats[i]) total_ring[cyc%256][i] = stats_cleared[i] + stats[i];
    endfunction

    function void check_reset_outputs(port_t p);
      if (p.tvalid !== 1'b0) error("o_axis_tvalid not low in reset");
      if (p.awready !== 1'b0 || p.wready !== 1'b0 || p.arready !== 1'b0)
        error("AXI4-Lite ready not low in reset");
      if (p.bvalid !== 1'b0 || p.rvalid !== 1'b0) error("AXI4-Lite valid not low in reset");
      if (p.irq !== 1'b0) error("o_irq not low in reset");
    endfunction

    // ingress
    function void add_bytes(gec_frame f, logic [SEG_W-1:0] data, int nb, bit eop);
      for (int b = 0; b < nb; b++) begin
        if (f.nbytes < WIN_BYTES && f.cap < 0) f.win[f.nbytes] = data[8*b+:8];
        f.last_cyc = cyc;
        f.nbytes++;
      end
      if (f.t < 0 && f.nbytes >= WIN_BYTES) begin
        f.t = cyc;
        f.longer = (f.nbytes > WIN_BYTES) || !eop;
      end
      if (f.nbytes > 65535) f.nbytes = 65535;
    endfunction

    function void close_frame(gec_frame f, bit err);
      f.ended   = 1;
      f.mac_err = f.mac_err | err;
      if (f.t < 0) begin
        f.t = cyc;
        f.longer = 0;
      end
    endfunction

    function void ingress(port_t p);
      for (int k = 0; k < SEG_NUM; k++) begin
        int nb;
        if (!p.seg_valid[k]) continue;
        nb = p.seg_eop[k] ? SEG_BYTES - int'(p.seg_empty[k]) : SEG_BYTES;
        if (p.seg_sop[k]) begin
          gec_frame f;
          if (open_f != null) begin
            irq_status[IRQ_BUS_ERROR] = 1;
            // the open frame ends at the previous segment, and is ready in this cycle
            if (open_f.t < 0) open_f.t = cyc;
            close_frame(open_f, 1);
            open_f = null;
          end
          f = new();
          if (trace)
            $display(
                "[%0d] model: sop seq %0d segment %0d handle %04h",
                cyc,
                next_seq,
                k,
                p.seg_handle[k]
            );
          f.seq = next_seq++;
          f.handle = p.seg_handle[k];
          f.sop_cyc = cyc;
          frames[f.seq] = f;
          sop_cur.push_back(f);
          stats[STAT_FRAMES_IN]++;
          open_f = f;
        end
        if (open_f == null) begin
          stats[STAT_DISCARD]++;
          irq_status[IRQ_DISCARD] = 1;
          continue;
        end
        if (open_f.seq < rel_seq) begin
          // released without EOP, remaining segments ignored
          if (p.seg_eop[k]) open_f = null;
          continue;
        end
        add_bytes(open_f, p.seg_data[k], nb, p.seg_eop[k]);
        if (p.seg_eop[k]) begin
          close_frame(open_f, p.seg_err[k]);
          open_f = null;
        end
      end
    endfunction

    // a frame without its first 256 bytes two cycles after its sop is captured as it stands
    function void capture_limit();
      if (open_f == null || open_f.t >= 0 || cyc < open_f.sop_cyc + 2) return;
      open_f.t = cyc;
      open_f.longer = 1;
      open_f.cap = open_f.nbytes;
    endfunction

    // header queue
    function void allocate();
      foreach (sop_prev[i]) begin
        gec_frame f = sop_prev[i];
        if (hq.size() < hq_num) hq.push_back(f);
        else begin
          f.cause = CAUSE_QFULL;
          stats[STAT_BYPASS_QFULL]++;
          irq_status[IRQ_BYPASS] = 1;
        end
      end
    endfunction

    function void dispatch();
      int lane = 0;
      int looked = 0;
      if (ptoks.size() > 0 && cyc >= ptoks[0].acc_cyc + 2 &&
          (hq.size() == 0 || hq[0].seq >= ptoks[0].pos)) begin
        apply_lane_cmd(ptoks.pop_front());
        return;
      end
      while (looked < 2 && hq.size() > 0) begin
        gec_frame f = hq[0];
        if (ptoks.size() > 0 && f.seq >= ptoks[0].pos) break;
        if (f.t >= 0 && cyc > f.t + AGE_MAX) begin
          f.cause = CAUSE_AGE;
          stats[STAT_BYPASS_AGE]++;
          irq_status[IRQ_BYPASS] = 1;
        end else if (f.t >= 0 && cyc >= f.t + READY_MIN) begin
          f.dispatched = 1;
          f.lane = lane++;
          evaluate(f);
        end else break;
        void'(hq.pop_front());
        looked++;
      end
    endfunction

    // parser, criteria, rules and action read
    function byte unsigned view(gec_frame f, int pos);
      if (pos < WIN_BYTES) return f.win[pos];
      return 8'd0;
    endfunction

    function void evaluate(gec_frame f);
      int cap = f.cap >= 0 ? f.cap : f.nbytes < WIN_BYTES ? f.nbytes : WIN_BYTES;
      int cursor = 0;
      int idx = int'(start_idx);
      logic [CONT_NUM-1:0][CONT_W-1:0] cont = '0;
      logic [CONT_NUM-1:0] cont_valid = '0;
      logic [CRIT_MAX-1:0] cv = '0;
      f.exc = '0;
      f.layer_cnt = 0;
      f.layer_off = '0;
      for (int layer = 0; layer < stage_num; layer++) begin
        ucode_t u;
        int len;
        int hi;
        int lo;
        bit used_oor;
        bit field_oor;
        bit hit;
        int next;
        logic [JT_KEY_W-1:0] key;
        if (idx >= uc_num) break;
        u = uc[idx];
        if (!u.valid) break;
        f.layer_off[layer] = layer_off_t'(cursor);
        f.layer_cnt++;
        hi = int'(view(f, cursor + int'(u.key_off_hi))) & int'(u.key_mask_hi);
        lo = int'(view(f, cursor + int'(u.key_off_lo))) & int'(u.key_mask_lo);
        used_oor = (u.key_mask_hi != 0 && cursor + int'(u.key_off_hi) >= cap) ||
            (u.key_mask_lo != 0 && cursor + int'(u.key_off_lo) >= cap) ||
            (u.len_scale != 0 && cursor + int'(u.len_off) >= cap);
        if (u.len_scale != 0)
          len = ((int'(view(
              f, cursor + int'(u.len_off)
          )) & int'(u.len_mask)) >> u.len_shift) * int'(u.len_scale) + int'(u.len_bias);
        else len = int'(u.len_bias);
        field_oor = 0;
        for (int fi = 0; fi < FIELD_NUM; fi++) begin
          field_t fd = u.fields[fi];
          if (!fd.en) continue;
          if (cursor + int'(fd.off) + int'(fd.size) < cap) begin
            logic [31:0] v = '0;
            for (int b = 0; b <= int'(fd.size); b++)
            v = (v << 8) | 32'(view(f, cursor + int'(fd.off) + b));
            cont[fd.cont] = v;
            cont_valid[fd.cont] = 1;
          end else field_oor = 1;
        end
        if (used_oor) begin
          if (f.longer) f.exc.overrun = 1;
          else f.exc.trunc = 1;
          break;
        end
        if (len == 0) begin
          f.exc.zero_len = 1;
          break;
        end
        if (cursor + len > cap || field_oor) begin
          if (f.longer) f.exc.overrun = 1;
          else f.exc.trunc = 1;
          break;
        end
        key  = {u.state, hi[7:0], lo[7:0]};
        hit  = 0;
        next = 0;
        for (int e = 0; e < jt_num; e++) begin
          if (jt[e].valid && ((key ^ jt[e].key) & jt[e].mask) == '0) begin
            hit  = 1;
            next = int'(jt[e].next);
            break;
          end
        end
        if (u.last || !hit) break;
        if (layer == stage_num - 1) begin
          f.exc.layers = 1;
          break;
        end
        cursor += len;
        idx = next;
      end

      // criteria
      for (int b = 0; b < CONT_NUM; b++) begin
        if (!cont_valid[b]) continue;
        for (int j = 0; j < crit_per_bank; j++) begin
          crit_t c = crit[b*CRIT_PER_BANK_MAX+j];
          if (c.valid && ((cont[b] ^ c.value) & c.mask) == '0) cv[b*CRIT_PER_BANK_MAX+j] = 1;
        end
      end

      // rules and action
      f.rule_hit = 0;
      f.rule = 0;
      for (int r = 0; r < rule_num; r++) begin
        if (rules[r].valid && ((cv ^ rules[r].value) & rules[r].mask) == '0) begin
          f.rule_hit = 1;
          f.rule = r;
          break;
        end
      end
      f.act_valid = f.rule_hit && act[f.rule][ACTION_W];
      f.act = action_t'(act[f.rule][ACTION_W-1:0]);
    endfunction

    // host writes, resolved by their response
    function bit cmd_valid(logic [31:0] w);
      int table_id = int'(w[3:0]);
      int op = int'(w[5:4]);
      int addr = int'(w[19:8]);
      if (table_id > T_COUNTER) return 0;
      if (op == 3) return 0;
      if (op == O_READ_CLEAR && table_id != T_COUNTER) return 0;
      if (addr >= table_size(table_id)) return 0;
      return 1;
    endfunction

    function void host_writes();
      while (wr_q.size() > 0 && wr_q[0].cyc <= cyc) begin
        gec_axil_wr w = wr_q.pop_front();
        logic [31:0] cur;
        int word;
        if (w.cyc < cyc) continue;
        if (w.resp == -1) begin
          error($sformatf("no write response within %0d cycles", MODEL_LAG));
          continue;
        end
        if (w.resp == -2) continue;
        if (int'(w.addr) >= int'(REG_DATA) && int'(w.addr) < int'(REG_DATA) + 4 * CMD_DATA_WORDS)
        begin
          word = (int'(w.addr) - int'(REG_DATA)) / 4;
          cur  = data_buf[word];
          for (int b = 0; b < 4; b++) if (w.strb[b]) cur[8*b+:8] = w.data[8*b+:8];
          data_buf[word] = cur;
        end else if (w.addr == REG_CTRL && w.strb[0] && w.data[0]) begin
          foreach (stats[i]) begin
            stats_cleared[i] += stats[i];
            stats[i] = '0;
          end
          last_clear_cyc = cyc;
        end else if (w.addr == REG_IRQ_STATUS && w.strb[0]) begin
          irq_status &= ~w.data[IRQ_NUM-1:0];
        end else if (w.addr == REG_IRQ_ENABLE && w.strb[0]) begin
          irq_enable = w.data[IRQ_NUM-1:0];
        end else if (w.addr == REG_CMD) begin
          bit ok = cmd_valid(w.data);
          if (w.resp == int'(RESP_OKAY)) begin
            gec_cmd c = new();
            if (!ok) error($sformatf("invalid command %08h accepted", w.data));
            c.table_id = int'(w.data[3:0]);
            c.op = int'(w.data[5:4]);
            c.addr = int'(w.data[19:8]);
            foreach (data_buf[i]) c.data[32*i+:32] = data_buf[i];
            c.acc_cyc = cyc;
            c.pos = next_seq;
            ptoks.push_back(c);
            cmd_accepted++;
          end else begin
            if (w.resp != int'(RESP_SLVERR)) error($sformatf("CMD write response %0d", w.resp));
            cmd_refused++;
            irq_status[IRQ_CMD_REFUSED] = 1;
          end
        end
      end
    endfunction

    // table access at the token's place in the lanes
    function void apply_lane_cmd(gec_cmd c);
      logic [CMD_DATA_W-1:0] rd = '0;
      bit wr = c.op == O_WRITE;
      case (c.table_id)
        T_START: begin
          if (wr) start_idx = c.data[UC_IDX_W-1:0];
          rd = CMD_DATA_W'(start_idx);
        end
        T_JUMP: begin
          if (wr) jt[c.addr] = c.data[JUMP_W-1:0];
          if (jt[c.addr].valid) rd = CMD_DATA_W'(jt[c.addr]);
        end
        T_UCODE: begin
          if (wr) uc[c.addr] = c.data[UCODE_W-1:0];
          if (uc[c.addr].valid) rd = CMD_DATA_W'(uc[c.addr]);
        end
        T_CRIT: begin
          if (wr) crit[c.addr] = c.data[CRIT_W-1:0];
          if (crit[c.addr].valid) rd = CMD_DATA_W'(crit[c.addr]);
        end
        T_RULE: begin
          if (wr) rules[c.addr] = c.data[RULE_W-1:0];
          if (rules[c.addr].valid) rd = CMD_DATA_W'(rules[c.addr]);
        end
        T_ACTION: begin
          if (wr) act[c.addr] = c.data[ACTION_W:0];
          if (act[c.addr][ACTION_W]) rd = CMD_DATA_W'(act[c.addr]);
        end
        default: begin
          rtoks.push_back(c);
          return;
        end
      endcase
      finish_cmd(c, rd);
    endfunction

    function void finish_cmd(gec_cmd c, logic [CMD_DATA_W-1:0] rd);
      if (c.op != O_WRITE) cmd_rdata.push_back(rd);
      cmd_done++;
      irq_status[IRQ_CMD_DONE] = 1;
    endfunction

    // default action and counters at release order
    function void apply_release_cmd(gec_cmd c);
      logic [CMD_DATA_W-1:0] rd = '0;
      if (trace)
        $display(
            "[%0d] model: table %0d op %0d addr %0d accepted %0d, before seq %0d",
            cyc,
            c.table_id,
            c.op,
            c.addr,
            c.acc_cyc,
            c.pos
        );
      if (c.table_id == T_DEFAULT) begin
        if (c.op == O_WRITE) dflt = c.data[ACTION_W-1:0];
        rd = CMD_DATA_W'(dflt);
      end else begin
        counter_t cnt = '0;
        cnt.packets = cnt_pkts[c.addr];
        cnt.bytes = cnt_bytes[c.addr];
        rd = CMD_DATA_W'(cnt);
        if (c.op == O_WRITE) begin
          cnt = c.data[COUNTER_W-1:0];
          cnt_pkts[c.addr] = cnt.packets;
          cnt_bytes[c.addr] = cnt.bytes;
        end else if (c.op == O_READ_CLEAR) begin
          cnt_pkts[c.addr]  = '0;
          cnt_bytes[c.addr] = '0;
        end
      end
      finish_cmd(c, rd);
    endfunction

    function void release_tokens();
      while (rtoks.size() > 0 && rtoks[0].pos <= rel_seq) apply_release_cmd(rtoks.pop_front());
    endfunction

    // up to four frames a cycle, so a frame behind four others is released a cycle late
    function void release_step();
      int released = 0;
      release_tokens();
      while (released < SEG_NUM && frames.exists(
          rel_seq
      ) && frames[rel_seq].t >= 0 && frames[rel_seq].t + RELEASE_AT <= cyc) begin
        gec_frame f = frames[rel_seq];
        release_frame(f);
        frames.delete(rel_seq);
        rel_seq++;
        released++;
        release_tokens();
      end
      rel_full = released == SEG_NUM;
    endfunction

    function void release_frame(gec_frame f);
      gec_exp e;
      desc_t d = '0;
      int len = f.nbytes > MAX_FRAME_LEN ? MAX_FRAME_LEN : f.nbytes;
      bit oversize = f.nbytes > MAX_FRAME_LEN || !f.ended;
      if (f.t + RELEASE_AT != cyc && !(rel_full && f.t + RELEASE_AT + 1 == cyc))
        error($sformatf("model released seq %0d late", f.seq));
      frames_released++;
      if (f.mac_err) stats[STAT_MAC_ERR]++;
      if (oversize) stats[STAT_OVERSIZE]++;
      // entries popped in this cycle still count as taken
      if (recq.size() + rec_popped >= REC_QUEUE_CAP) begin
        stats[STAT_LOST]++;
        irq_status[IRQ_LOST] = 1;
        frames_lost++;
        lost_handles.push_back(f.handle);
        lost_seqs.push_back(f.seq);
        return;
      end
      d.handle = f.handle;
      d.seq = seq_t'(f.seq);
      d.length = len_t'(len);
      d.mac_err = f.mac_err;
      d.oversize = oversize;
      d.action = dflt;
      e = new();
      e.t = f.t;
      if (f.cause != CAUSE_NONE) begin
        d.cause = f.cause;
      end else if (res_count + res_popped >= RES_QUEUE_CAP) begin
        d.cause = CAUSE_DEMOTED;
        stats[STAT_DEMOTED]++;
        irq_status[IRQ_DEMOTED] = 1;
      end else begin
        e.classified = 1;
        res_count++;
        frames_classified++;
        stats[STAT_CLASSIFIED]++;
        d.classified = 1;
        d.rule_hit = f.rule_hit;
        d.rule = rule_idx_t'(f.rule);
        d.exc = f.exc;
        d.layer_cnt = LAYER_CNT_W'(f.layer_cnt);
        d.lane = f.lane[0];
        d.layer_off = f.layer_off;
        if (f.act_valid) d.action = f.act;
        if (f.exc.overrun) stats[STAT_EXC_OVERRUN]++;
        if (f.exc.trunc) stats[STAT_EXC_TRUNC]++;
        if (f.exc.zero_len) stats[STAT_EXC_ZERO]++;
        if (f.exc.layers) stats[STAT_EXC_LAYERS]++;
        if (f.rule_hit) begin
          frames_rule++;
          if (rule_seen.exists(f.rule)) rule_seen[f.rule]++;
          else rule_seen[f.rule] = 1;
          cnt_pkts[f.rule] += 1;
          cnt_bytes[f.rule] += BYTE_CNT_W'(len);
        end else stats[STAT_NO_RULE]++;
      end
      e.desc = d;
      recq.push_back(e);
      if (recq.size() + rec_popped > recq_peak) recq_peak = recq.size() + rec_popped;
      if (log_rules) rule_log[f.seq] = !e.classified ? -2 : f.rule_hit ? f.rule : -1;
    endfunction

    // output register and scoreboard
    function void output_step(port_t p);
      if (p.tvalid !== out_valid) begin
        if (out_valid)
          error($sformatf(
                "descriptor seq %0d (t %0d) expected, o_axis_tvalid low",
                out_reg[0].desc.seq,
                out_reg[0].t
                ));
        else error("o_axis_tvalid high, no descriptor expected");
      end else if (out_valid) begin
        check_beat(p);
      end
      if (!out_valid || p.tready) begin
        if (out_valid) begin
          stats[STAT_DESC_OUT] += STAT_W'(out_reg.size());
          foreach (out_reg[i]) taken_handles.push_back(out_reg[i].desc.handle);
        end
        out_reg.delete();
        while (out_reg.size() < DESC_SLOTS && recq.size() > 0) begin
          gec_exp e = recq.pop_front();
          rec_popped++;
          if (e.classified) begin
            res_count--;
            res_popped++;
          end
          out_reg.push_back(e);
        end
        out_valid = out_reg.size() > 0;
      end
    endfunction

    function void check_beat(port_t p);
      logic [AXIS_KEEP_W-1:0] keep = '0;
      for (int i = 0; i < out_reg.size(); i++) keep[32*i+:32] = '1;
      if (p.tkeep !== keep)
        error($sformatf("tkeep %h, expected %0d slots", p.tkeep, out_reg.size()));
      if (p.tlast !== 1'b1) error("tlast low");
      for (int i = 0; i < out_reg.size(); i++) begin
        desc_t got = p.tdata[DESC_W*i+:DESC_W];
        desc_t exp = out_reg[i].desc;
        if (got !== exp) error($sformatf("slot %0d: %s", i, desc_diff(got, exp)));
        if (cyc - out_reg[i].t < lat_min) lat_min = cyc - out_reg[i].t;
        if (cyc - out_reg[i].t > lat_max) lat_max = cyc - out_reg[i].t;
      end
      if (p.tready) descs_seen += out_reg.size();
    endfunction

    function string desc_diff(desc_t g, desc_t e);
      string s = $sformatf("seq %0d handle %h:", e.seq, e.handle);
      if (g.handle !== e.handle) s = {s, $sformatf(" handle %h/%h", g.handle, e.handle)};
      if (g.seq !== e.seq) s = {s, $sformatf(" seq %0d/%0d", g.seq, e.seq)};
      if (g.length !== e.length) s = {s, $sformatf(" length %0d/%0d", g.length, e.length)};
      if (g.classified !== e.classified)
        s = {s, $sformatf(" classified %b/%b", g.classified, e.classified)};
      if (g.rule_hit !== e.rule_hit) s = {s, $sformatf(" rule_hit %b/%b", g.rule_hit, e.rule_hit)};
      if (g.rule !== e.rule) s = {s, $sformatf(" rule %0d/%0d", g.rule, e.rule)};
      if (g.cause !== e.cause) s = {s, $sformatf(" cause %0d/%0d", g.cause, e.cause)};
      if (g.mac_err !== e.mac_err) s = {s, $sformatf(" mac_err %b/%b", g.mac_err, e.mac_err)};
      if (g.oversize !== e.oversize) s = {s, $sformatf(" oversize %b/%b", g.oversize, e.oversize)};
      if (g.exc !== e.exc) s = {s, $sformatf(" exc %b/%b", g.exc, e.exc)};
      if (g.action !== e.action) s = {s, $sformatf(" action %h/%h", g.action, e.action)};
      if (g.layer_cnt !== e.layer_cnt)
        s = {s, $sformatf(" layer_cnt %0d/%0d", g.layer_cnt, e.layer_cnt)};
      if (g.lane !== e.lane) s = {s, $sformatf(" lane %b/%b", g.lane, e.lane)};
      if (g.layer_off !== e.layer_off)
        s = {s, $sformatf(" layer_off %h/%h", g.layer_off, e.layer_off)};
      if (g.rsvd_lo !== e.rsvd_lo || g.rsvd_hi !== e.rsvd_hi) s = {s, " reserved bits"};
      return {s, " (seen/expected)"};
    endfunction

    function bit idle();
      return frames.size() == 0 && recq.size() == 0 && !out_valid && ptoks.size() == 0 &&
          rtoks.size() == 0 && hist.size() == 0;
    endfunction

  endclass

endpackage
