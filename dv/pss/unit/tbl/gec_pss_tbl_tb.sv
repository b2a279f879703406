module gec_pss_tbl_tb;
  import gec_pss_pkg::*;

  parameter int SIG_NUM = SIG_NUM_MAX;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int LOG_W = 8;
  localparam int LONG_FRAME = 125;
  localparam int NOISE_GUARD = 100;
  localparam logic [47:0] COUNT_MASK = '1;

  // register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_COMMIT = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] A_STAT = 12'h100;
  localparam logic [11:0] A_COUNT = 12'h200;
  localparam logic [11:0] A_SIG = 12'h800;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // host
  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // ingress, accumulator and output stand-ins
  logic [BANK_NUM-1:0] bank_busy = '0;
  logic [CLOSE_NUM_W-1:0] ev_frames = '0;
  logic [CLOSE_NUM_W-1:0] ev_matched = '0;
  logic [CLOSE_NUM_W-1:0] ev_mac_err = '0;
  logic [CLOSE_NUM_W-1:0] ev_lost = '0;
  logic [CLOSE_NUM_W-1:0] ev_bus_err = '0;
  logic [CLOSE_NUM_W-1:0] ev_discard = '0;
  logic [SIG_NUM_MAX-1:0][SIG_CNT_W-1:0] sig_count = '0;

  // between the units
  pss_sig_t [BANK_NUM-1:0][SIG_NUM_MAX-1:0] sig;
  logic active_bank;
  logic [BANK_NUM-1:0][EPOCH_W-1:0] epoch;
  logic scan_enable;
  logic tbl_write;
  logic [SIG_IDX_W-1:0] tbl_write_sig;
  logic [SIG_WORD_W-1:0] tbl_write_word;
  logic [AXIL_DATA_W-1:0] tbl_write_data;
  logic [AXIL_DATA_W/8-1:0] tbl_write_strb;
  logic [SIG_IDX_W-1:0] tbl_read_sig;
  logic [SIG_WORD_W-1:0] tbl_read_word;
  logic [AXIL_DATA_W-1:0] tbl_read_data;
  logic commit;
  logic commit_pending;
  logic commit_done;
  logic [SIG_NUM_MAX-1:0] count_clear;
  logic count_clear_all;

  gec_pss_tbl #(
      .SIG_NUM(SIG_NUM)
  ) u_tbl (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_write         (tbl_write),
      .i_write_sig     (tbl_write_sig),
      .i_write_word    (tbl_write_word),
      .i_write_data    (tbl_write_data),
      .i_write_strb    (tbl_write_strb),
      .i_read_sig      (tbl_read_sig),
      .i_read_word     (tbl_read_word),
      .o_read_data     (tbl_read_data),
      .i_commit        (commit),
      .o_commit_pending(commit_pending),
      .o_commit_done   (commit_done),
      .i_bank_busy     (bank_busy),
      .o_active_bank   (active_bank),
      .o_epoch         (epoch),
      .o_sig           (sig)
  );

  gec_pss_csr u_csr (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_axil_awvalid   (awvalid),
      .o_axil_awready   (awready),
      .i_axil_awaddr    (awaddr),
      .i_axil_wvalid    (wvalid),
      .o_axil_wready    (wready),
      .i_axil_wdata     (wdata),
      .i_axil_wstrb     (wstrb),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (bready),
      .o_axil_bresp     (bresp),
      .i_axil_arvalid   (arvalid),
      .o_axil_arready   (arready),
      .i_axil_araddr    (araddr),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (rready),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .o_irq            (irq),
      .o_scan_enable    (scan_enable),
      .o_tbl_write      (tbl_write),
      .o_tbl_write_sig  (tbl_write_sig),
      .o_tbl_write_word (tbl_write_word),
      .o_tbl_write_data (tbl_write_data),
      .o_tbl_write_strb (tbl_write_strb),
      .o_tbl_read_sig   (tbl_read_sig),
      .o_tbl_read_word  (tbl_read_word),
      .i_tbl_read_data  (tbl_read_data),
      .o_commit         (commit),
      .i_commit_pending (commit_pending),
      .i_commit_done    (commit_done),
      .i_epoch          (epoch[active_bank]),
      .i_bus_err        (ev_bus_err),
      .i_discard        (ev_discard),
      .i_frames         (ev_frames),
      .i_matched        (ev_matched),
      .i_mac_err        (ev_mac_err),
      .i_lost           (ev_lost),
      .i_sig_count      (sig_count),
      .o_count_clear    (count_clear),
      .o_count_clear_all(count_clear_all)
  );

  always #5 clk = ~clk;

  // seeded generator
  logic [63:0] rng = 64'h9E37_79B9_7F4A_7C15;

  function automatic logic [63:0] rnd();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(rnd() % 64'(range));
  endfunction

  int errors = 0;
  int cycle = 0;
  int reset_count = 0;

  task automatic fail(string what);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // reference model, written from the register map and the commit rules
  logic [31:0] host_word[SIG_NUM_MAX][SIG_WORDS];
  logic [31:0] bank_word[BANK_NUM][SIG_NUM_MAX][SIG_WORDS];
  logic m_active;
  logic [EPOCH_W-1:0] m_epoch[BANK_NUM];
  logic m_pulse;
  logic m_switched;
  logic m_last_done;
  int m_accept_cycle;
  logic [LOG_W-1:0] m_busy_log[BANK_NUM];
  logic m_scan_reg;
  logic m_scan_port;
  logic [IRQ_NUM-1:0] m_status;
  logic [IRQ_NUM-1:0] m_enable;
  logic [47:0] m_stat[STAT_NUM];
  logic [15:0] m_stat_hi[STAT_NUM];
  logic [15:0] m_count_hi[SIG_NUM_MAX];
  logic [1:0] exp_bresp[$];
  logic [31:0] exp_rdata[$];

  // what a frame with its SOP in this cycle must be given
  logic sop_bank;
  logic [EPOCH_W-1:0] sop_epoch;
  logic sop_scan;
  logic prev_sop;
  logic prev_bank;
  logic [EPOCH_W-1:0] prev_epoch;
  logic prev_scan;

  // ingress stand-in, a frame keeps its bank busy from SOP + 2 for its lifetime
  typedef struct packed {
    logic bank;
    int   start;
    int   stop;
  } frame_t;

  frame_t frames[$];
  logic sop_now = 1'b0;
  logic sop_force = 1'b0;
  int sop_rate = 0;
  int long_rate = 0;
  int force_len = -1;
  int noise_rate = 0;
  int noise_until[BANK_NUM];
  logic [BANK_NUM-1:0] busy_force = '0;

  // accumulator and event stand-ins
  logic [47:0] acc_count[SIG_NUM_MAX];
  int ev_rate = 0;

  // coverage of requests that meet
  int n_commits = 0;
  int n_done = 0;
  int n_done_earliest = 0;
  int n_done_edge = 0;
  int n_done_late = 0;
  int n_refuse_write = 0;
  int n_refuse_commit = 0;
  int n_refuse_at_done = 0;
  int n_commit_at_done = 0;
  int n_write_after_done = 0;
  int n_commit_after_done = 0;
  int n_read_pending = 0;
  int n_sop_at_accept = 0;
  int n_sop_after_accept = 0;
  int n_sop_at_ctrl = 0;
  int n_sop_after_ctrl = 0;
  int n_partial = 0;
  int n_clear_event = 0;
  int n_w1c_event = 0;
  int n_count_clear = 0;
  int n_count_carry = 0;
  int n_stat_high = 0;
  int n_rw_same = 0;
  int n_reset_pending = 0;
  int n_first_access = 0;
  int n_first_sop = 0;
  int watchdog = 200000;
  logic [STAT_NUM-1:0][STAT_W-1:0] stat_force_value;
  int n_epoch_wrap = 0;
  int n_irq = 0;
  int n_frames_checked = 0;
  int n_reads = 0;
  int n_writes = 0;
  logic m_scan_changed;
  logic first_cycle;

  function automatic logic [31:0] word_bits(int word);
    if (word < 8) return 32'hFFFF_FFFF;
    if (word == 8) return 32'h0000_0F03;
    if (word == 9) return 32'h3FFF_3FFF;
    return 32'h0;
  endfunction

  function automatic logic [31:0] strb_bits(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // table words of one signature as the compare sees them
  function automatic pss_sig_t expected_sig(int bank, int entry);
    pss_sig_t result = '0;
    logic [31:0] ctrl_word;
    logic [31:0] window_word;
    if (entry >= SIG_NUM) return result;
    for (int slot = 0; slot < SIG_BYTES; slot++) begin
      result.value[slot] = bank_word[bank][entry][slot/4][8*(slot%4)+:8];
      result.mask[slot]  = bank_word[bank][entry][4+slot/4][8*(slot%4)+:8];
    end
    ctrl_word = bank_word[bank][entry][8];
    window_word = bank_word[bank][entry][9];
    result.enable = ctrl_word[0];
    result.nocase = ctrl_word[1];
    result.len_m1 = ctrl_word[11:8];
    result.win_start = window_word[13:0];
    result.win_end = window_word[29:16];
    return result;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    if (word[11]) begin
      int entry = int'(word[10:6]);
      return (entry < SIG_NUM) ? host_word[entry][word[5:2]] : 32'h0;
    end
    if (word == A_ID) return 32'h5053_5331;
    if (word == A_VERSION) return 32'h0001_0000;
    if (word == A_CTRL) return {31'b0, m_scan_reg};
    if (word == A_STATUS) return {16'b0, m_epoch[m_active], 7'b0, m_pulse || m_switched};
    if (word == A_IRQ_STATUS) return 32'(m_status);
    if (word == A_IRQ_ENABLE) return 32'(m_enable);
    if (word >= A_STAT && word < A_STAT + 12'(8 * STAT_NUM)) begin
      int stat = int'(word[7:3]);
      return word[2] ? {16'b0, m_stat_hi[stat]} : m_stat[stat][31:0];
    end
    if (word >= A_COUNT && word < A_COUNT + 12'(8 * SIG_NUM_MAX)) begin
      int count = int'(word[7:3]);
      return word[2] ? {16'b0, m_count_hi[count]} : sig_count[count][31:0];
    end
    return 32'h0;
  endfunction

  task automatic model_reset();
    for (int entry = 0; entry < SIG_NUM_MAX; entry++) begin
      for (int word = 0; word < SIG_WORDS; word++) begin
        host_word[entry][word] = '0;
        for (int bank = 0; bank < BANK_NUM; bank++) bank_word[bank][entry][word] = '0;
      end
      m_count_hi[entry] = '0;
      acc_count[entry]  = '0;
    end
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      m_epoch[bank] = '0;
      m_busy_log[bank] = '0;
    end
    for (int stat = 0; stat < STAT_NUM; stat++) begin
      m_stat[stat] = '0;
      m_stat_hi[stat] = '0;
    end
    m_active = 1'b0;
    m_pulse = 1'b0;
    m_switched = 1'b0;
    m_last_done = 1'b0;
    m_scan_reg = 1'b0;
    m_scan_port = 1'b0;
    m_scan_changed = 1'b0;
    m_status = '0;
    m_enable = '0;
    sop_bank = 1'b0;
    sop_epoch = '0;
    sop_scan = 1'b0;
    prev_sop = 1'b0;
    frames.delete();
    exp_bresp.delete();
    exp_rdata.delete();
  endtask

  // outputs against the model state at the start of the cycle
  task automatic check_outputs();
    if (active_bank != m_active)
      fail($sformatf("active bank %0d, expected %0d", active_bank, m_active));
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      if (epoch[bank] != m_epoch[bank]) begin
        fail($sformatf("epoch of bank %0d is %0d, expected %0d", bank, epoch[bank], m_epoch[bank]));
      end
      for (int entry = 0; entry < SIG_NUM_MAX; entry++) begin
        if (sig[bank][entry] != expected_sig(bank, entry)) begin
          fail($sformatf("bank %0d signature %0d differs from the model", bank, entry));
        end
      end
    end
    if (commit != m_pulse) fail($sformatf("commit pulse %b, expected %b", commit, m_pulse));
    if (commit_pending != (m_pulse || m_switched)) begin
      fail($sformatf("commit pending %b, expected %b", commit_pending, m_pulse || m_switched));
    end
    if (scan_enable != m_scan_port)
      fail($sformatf("scan enable %b, expected %b", scan_enable, m_scan_port));
    if (irq != |(m_status & m_enable)) begin
      fail($sformatf("o_irq %b, status %h enable %h", irq, m_status, m_enable));
    end
    if (rresp != OKAY && rvalid) fail("rresp not OKAY");
  endtask

  // one cycle of the model, inputs of the cycle that ends at this edge
  task automatic model_step();
    logic old_bank = !m_active;
    logic pending_now = m_pulse || m_switched;
    logic done_expect;
    logic read_now = arvalid && arready;
    logic [11:0] read_word = {araddr[11:2], 2'b00};
    logic commit_accept = 1'b0;
    logic scan_write = 1'b0;
    logic scan_value = 1'b0;
    logic stats_clear = 1'b0;
    logic [SIG_NUM_MAX-1:0] clear_expect = '0;
    logic [IRQ_NUM-1:0] irq_event = '0;
    logic [IRQ_NUM-1:0] irq_clear = '0;
    logic [STAT_NUM-1:0][2:0] inc;

    check_outputs();
    if (first_cycle && awvalid && wvalid && arvalid) n_first_access++;
    if (first_cycle && sop_now) n_first_sop++;

    done_expect = m_switched && !bank_busy[old_bank] && (m_busy_log[old_bank][CMP_LAT-1:0] == '0);
    if (commit_done != done_expect) begin
      fail($sformatf("commit done %b, expected %b", commit_done, done_expect));
    end

    // ingress stand-in latches bank, epoch and scan enable one cycle after SOP
    if (prev_sop) begin
      int length = (force_len >= 0) ? force_len : (pick(
          100
      ) < 32'(long_rate)) ? int'(pick(
          LONG_FRAME + 1
      )) : int'(pick(
          12
      ));
      frame_t frame;
      n_frames_checked++;
      if (active_bank != prev_bank) begin
        fail($sformatf("frame took bank %0d, expected %0d", active_bank, prev_bank));
      end
      if (epoch[active_bank] != prev_epoch) begin
        fail($sformatf("frame took epoch %0d, expected %0d", epoch[active_bank], prev_epoch));
      end
      if (scan_enable != prev_scan) begin
        fail($sformatf("frame took scan enable %b, expected %b", scan_enable, prev_scan));
      end
      frame.bank  = active_bank;
      frame.start = cycle + 1;
      frame.stop  = cycle + 1 + length;
      frames.push_back(frame);
    end
    prev_sop   = sop_now;
    prev_bank  = sop_bank;
    prev_epoch = sop_epoch;
    prev_scan  = sop_scan;
    if (sop_now && m_pulse) n_sop_after_accept++;
    if (sop_now && m_scan_changed) n_sop_after_ctrl++;

    // read request sees the state before this cycle's writes
    if (read_now) begin
      n_reads++;
      exp_rdata.push_back(model_read(araddr));
      if (read_word[11] && pending_now) n_read_pending++;
      if (read_word >= A_STAT && read_word < A_STAT + 12'(8 * STAT_NUM) && !read_word[2]) begin
        int stat = int'(read_word[7:3]);
        m_stat_hi[stat] = m_stat[stat][47:32];
      end
      if (read_word >= A_STAT && read_word < A_STAT + 12'(8 * STAT_NUM) && read_word[2]) begin
        if (m_stat_hi[int'(read_word[7:3])] != 0) n_stat_high++;
      end
      if (read_word >= A_COUNT && read_word < A_COUNT + 12'(8 * SIG_NUM_MAX)) begin
        int count = int'(read_word[7:3]);
        if (!read_word[2]) m_count_hi[count] = sig_count[count][47:32];
        else if (m_count_hi[count] != sig_count[count][47:32]) n_count_carry++;
      end
    end

    // responses
    if (bvalid && bready) begin
      if (exp_bresp.size() == 0) fail("write response without a request");
      else begin
        logic [1:0] resp = exp_bresp.pop_front();
        if (bresp != resp) fail($sformatf("bresp %b, expected %b", bresp, resp));
      end
    end
    if (rvalid && rready) begin
      if (exp_rdata.size() == 0) fail("read data without a request");
      else begin
        logic [31:0] value = exp_rdata.pop_front();
        if (rdata != value) fail($sformatf("rdata %h, expected %h", rdata, value));
      end
    end

    // write, AW and W are taken together
    if ((awvalid && awready) != (wvalid && wready)) fail("AW and W taken apart");
    if (awvalid && awready) begin
      logic [11:0] word = {awaddr[11:2], 2'b00};
      logic [31:0] bits = strb_bits(wstrb);
      logic [ 1:0] resp = OKAY;
      n_writes++;
      if (read_now && (read_word == word)) n_rw_same++;
      if (word[11]) begin
        int entry = int'(word[10:6]);
        int index = int'(word[5:2]);
        if (pending_now) begin
          resp = SLVERR;
          n_refuse_write++;
          if (done_expect) n_refuse_at_done++;
        end else begin
          logic [31:0] value = ((host_word[entry][index] & ~bits) | (wdata & bits)) & word_bits(
              index
          );
          if (wstrb != 4'hF) n_partial++;
          if (m_last_done) n_write_after_done++;
          if (entry < SIG_NUM) begin
            host_word[entry][index] = value;
            bank_word[old_bank][entry][index] = value;
          end
        end
      end else if (word == A_COMMIT) begin
        if (wstrb[0] && wdata[0]) begin
          if (pending_now) begin
            resp = SLVERR;
            n_refuse_commit++;
            if (done_expect) n_commit_at_done++;
          end else begin
            commit_accept = 1'b1;
            if (m_last_done) n_commit_after_done++;
          end
        end
      end else if (word == A_CTRL) begin
        if (wstrb[0]) begin
          scan_write  = 1'b1;
          scan_value  = wdata[0];
          stats_clear = wdata[1];
        end
      end else if (word == A_IRQ_STATUS) begin
        irq_clear = wdata[IRQ_NUM-1:0] & bits[IRQ_NUM-1:0];
      end else if (word == A_IRQ_ENABLE) begin
        m_enable = (m_enable & ~bits[IRQ_NUM-1:0]) | (wdata[IRQ_NUM-1:0] & bits[IRQ_NUM-1:0]);
      end else if (word >= A_COUNT && word < A_COUNT + 12'(8 * SIG_NUM_MAX) && !word[2]) begin
        clear_expect[int'(word[7:3])] = 1'b1;
        n_count_clear++;
      end
      if (resp == SLVERR) irq_event[IRQ_REFUSED] = 1'b1;
      exp_bresp.push_back(resp);
    end
    if (count_clear != clear_expect)
      fail($sformatf("count clear %h, expected %h", count_clear, clear_expect));
    if (count_clear_all != stats_clear) fail($sformatf("count clear all %b", count_clear_all));
    if (sop_now && commit_accept) n_sop_at_accept++;
    if (sop_now && scan_write && (scan_value != m_scan_reg)) n_sop_at_ctrl++;

    // commit progression at the end of the cycle
    if (done_expect) begin
      for (int entry = 0; entry < SIG_NUM_MAX; entry++) begin
        for (int word = 0; word < SIG_WORDS; word++) begin
          bank_word[old_bank][entry][word] = bank_word[m_active][entry][word];
        end
      end
      m_epoch[old_bank] = m_epoch[m_active];
      m_switched = 1'b0;
      irq_event[IRQ_COMMIT_DONE] = 1'b1;
      n_done++;
      if (cycle == m_accept_cycle + 2) n_done_earliest++;
      if (m_busy_log[old_bank][CMP_LAT]) n_done_edge++;
      if (cycle >= m_accept_cycle + TIMEOUT_CYCLES) n_done_late++;
    end
    if (m_pulse) begin
      if (m_epoch[m_active] == 8'hFF) n_epoch_wrap++;
      m_epoch[old_bank] = m_epoch[m_active] + 8'd1;
      m_active = old_bank;
      m_switched = 1'b1;
    end
    m_pulse = commit_accept;
    m_last_done = done_expect;
    if (commit_accept) begin
      sop_bank = !sop_bank;
      sop_epoch = sop_epoch + 8'd1;
      m_accept_cycle = cycle;
      n_commits++;
    end

    // scan enable reaches the port one cycle after the register
    m_scan_port = m_scan_reg;
    m_scan_changed = scan_write && (scan_value != m_scan_reg);
    if (scan_write) m_scan_reg = scan_value;
    sop_scan = m_scan_reg;

    // statistics, clear first
    inc = '0;
    inc[STAT_FRAMES] = ev_frames;
    inc[STAT_MATCHED] = ev_matched;
    inc[STAT_LOST] = ev_lost;
    inc[STAT_BUS_ERR] = ev_bus_err;
    inc[STAT_DISCARD] = ev_discard;
    inc[STAT_MAC_ERR] = ev_mac_err;
    if (stats_clear && (inc != '0)) n_clear_event++;
    for (int stat = 0; stat < STAT_NUM; stat++) begin
      m_stat[stat] = ((stats_clear ? 48'd0 : m_stat[stat]) + 48'(inc[stat])) & COUNT_MASK;
    end

    // accumulator stand-in applies its clears, then counts
    for (int count = 0; count < SIG_NUM_MAX; count++) begin
      if (count_clear[count] || count_clear_all) acc_count[count] = '0;
      if (ev_rate > 0 && pick(4) == 0)
        acc_count[count] = (acc_count[count] + 48'(pick(6))) & COUNT_MASK;
    end

    // sticky status, an event beats its clear
    irq_event[IRQ_LOST] = ev_lost != 0;
    irq_event[IRQ_BUS_ERR] = ev_bus_err != 0;
    irq_event[IRQ_DISCARD] = ev_discard != 0;
    if ((irq_clear & irq_event) != 0) n_w1c_event++;
    m_status = (m_status & ~irq_clear) | irq_event;
    if (irq) n_irq++;

    for (int bank = 0; bank < BANK_NUM; bank++) begin
      m_busy_log[bank] = {m_busy_log[bank][LOG_W-2:0], bank_busy[bank]};
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail("handshake output or irq high in reset");
      end
      if (m_pulse || m_switched) n_reset_pending++;
      model_reset();
      reset_count++;
      first_cycle = 1'b1;
    end else begin
      model_step();
      first_cycle = 1'b0;
    end
    cycle++;
    if (cycle > watchdog) begin
      fail("watchdog, the test stopped making progress");
      $display("FAIL");
      $finish;
    end
  end

  // stand-in drivers, at the falling edge for the next rising edge
  always @(negedge clk) begin
    logic [BANK_NUM-1:0] busy;
    logic pending_long;
    busy = '0;
    pending_long = (m_pulse || m_switched) && (cycle > m_accept_cycle + NOISE_GUARD);
    while (frames.size() > 0 && frames[0].stop < cycle) void'(frames.pop_front());
    foreach (frames[index]) begin
      if (frames[index].start <= cycle && cycle <= frames[index].stop)
        busy[frames[index].bank] = 1'b1;
    end
    for (int bank = 0; bank < BANK_NUM; bank++) begin
      logic guarded;
      guarded = pending_long && (1'(bank) != m_active);
      if (noise_rate > 0 && !guarded && pick(100) < 32'(noise_rate)) begin
        noise_until[bank] = cycle + int'(pick(3));
      end
      if (guarded) noise_until[bank] = -1;
      if (cycle <= noise_until[bank]) busy[bank] = 1'b1;
    end
    bank_busy <= busy | busy_force;
    sop_now   <= sop_force || (sop_rate > 0 && pick(100) < 32'(sop_rate));
    sop_force <= 1'b0;
    if (ev_rate > 0) begin
      int unsigned span;
      span = (ev_rate > 1) ? 6 : 2;
      ev_frames  <= CLOSE_NUM_W'(pick(span));
      ev_matched <= CLOSE_NUM_W'(pick(span));
      ev_mac_err <= CLOSE_NUM_W'(pick(span) * pick(2));
      ev_lost    <= CLOSE_NUM_W'(pick(span) * (pick(8) == 0 ? 1 : 0));
      ev_bus_err <= CLOSE_NUM_W'(pick(span) * (pick(8) == 0 ? 1 : 0));
      ev_discard <= CLOSE_NUM_W'(pick(span) * (pick(8) == 0 ? 1 : 0));
    end else begin
      ev_frames  <= '0;
      ev_matched <= '0;
      ev_mac_err <= '0;
      ev_lost    <= '0;
      ev_bus_err <= '0;
      ev_discard <= '0;
    end
    for (int count = 0; count < SIG_NUM_MAX; count++) sig_count[count] <= acc_count[count];
  end

  // host, acting just after the falling edge
  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      #1;
    end
  endtask

  // exact: AW and W together with bready high, accepted in the next cycle
  task automatic axi_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           logic exact = 1'b0);
    int   resets = reset_count;
    int   aw_start = 0;
    int   w_start = 0;
    int   steps = 0;
    logic done = 1'b0;
    if (!exact) begin
      if (pick(2) == 0) aw_start = int'(pick(4));
      else w_start = int'(pick(4));
    end
    awaddr = addr;
    wdata  = data;
    wstrb  = strb;
    bready = exact || (pick(2) == 0);
    while (!done && resets == reset_count) begin
      awvalid = steps >= aw_start;
      wvalid  = steps >= w_start;
      @(posedge clk);
      done = awvalid && awready;
      step();
      steps++;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    done    = 1'b0;
    while (!done && resets == reset_count) begin
      bready = exact || (pick(3) != 0);
      @(posedge clk);
      done = bvalid && bready;
      step();
    end
    bready = 1'b0;
  endtask

  task automatic axi_read(logic [11:0] addr);
    int   resets = reset_count;
    logic done = 1'b0;
    araddr  = addr;
    arvalid = 1'b1;
    while (!done && resets == reset_count) begin
      @(posedge clk);
      done = arready;
      step();
    end
    arvalid = 1'b0;
    done = 1'b0;
    while (!done && resets == reset_count) begin
      rready = pick(3) != 0;
      @(posedge clk);
      done = rvalid && rready;
      step();
    end
    rready = 1'b0;
  endtask

  function automatic logic [11:0] sig_addr(int entry, int word);
    return A_SIG + 12'(64 * entry + 4 * word);
  endfunction

  function automatic logic [11:0] random_addr();
    logic [11:0] addr;
    int unsigned choice = pick(16);
    case (choice)
      0, 1: addr = 12'(4 * pick(8));
      2: addr = 12'(4 * pick(64));
      3: addr = A_STAT + 12'(4 * pick(2 * STAT_NUM + 4));
      4, 5: addr = A_COUNT + 12'(4 * pick(64));
      6, 7, 8: addr = sig_addr(int'(pick(SIG_NUM)), int'(pick(10)));
      9: addr = sig_addr(int'(pick(32)), int'(pick(16)));
      10: addr = 12'(rnd());
      11: addr = A_STATUS;
      default: addr = sig_addr(int'(pick(SIG_NUM)), int'(pick(SIG_WORDS)));
    endcase
    return {addr[11:2], 2'(rnd())};
  endfunction

  function automatic logic [3:0] random_strb();
    return (pick(3) == 0) ? 4'(rnd()) : 4'hF;
  endfunction

  // background reader
  logic reader_on = 1'b0;
  logic reader_idle = 1'b1;

  initial begin
    forever begin
      step();
      if (reader_on) begin
        reader_idle = 1'b0;
        axi_read(random_addr());
        reader_idle = 1'b1;
      end
    end
  end

  task automatic reader_stop();
    reader_on = 1'b0;
    while (!reader_idle) step();
  endtask

  task automatic reset_for(int cycles);
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle();
    int limit = 0;
    while ((commit_pending || frames.size() > 0 || bank_busy != '0) && limit < 400) begin
      step();
      limit++;
    end
    if (limit >= 400) fail("commit or frames did not drain");
  endtask

  task automatic random_write();
    int unsigned choice = pick(20);
    case (choice)
      0, 1: axi_write(A_COMMIT, 32'(rnd()) | 32'(pick(4) != 0), random_strb());
      2: axi_write(A_CTRL, 32'(pick(2)) | (pick(8) == 0 ? 32'h2 : 32'h0), random_strb());
      3: axi_write(A_IRQ_STATUS, 32'(rnd()), random_strb());
      4: axi_write(A_IRQ_ENABLE, 32'(rnd()), random_strb());
      5: axi_write(A_COUNT + 12'(4 * pick(64)), 32'(rnd()), random_strb());
      6: axi_write(random_addr(), 32'(rnd()), random_strb());
      default:
      axi_write(sig_addr(int'(pick(SIG_NUM)), int'(pick(SIG_WORDS))), 32'(rnd()), random_strb());
    endcase
  endtask

  // completion against a scripted busy on the old bank
  // The write or commit goes out so that it is accepted at the given offset
  // from the completion cycle. A glitch of one busy cycle after some low
  // cycles restarts the idle count.
  task automatic completion_case(int glitch_lows, int offset, logic kind);
    logic old_bank;
    wait_idle();
    old_bank = m_active;
    busy_force[old_bank] = 1'b1;
    axi_write(A_COMMIT, 32'h1, 4'h1, 1'b1);
    step(int'(pick(5)));
    if (glitch_lows > 0) begin
      busy_force[old_bank] = 1'b0;
      step(glitch_lows);
      busy_force[old_bank] = 1'b1;
      step();
    end
    busy_force[old_bank] = 1'b0;
    if (CMP_LAT + offset > 0) step(CMP_LAT + offset);
    if (kind) axi_write(A_COMMIT, 32'h1, 4'hF, 1'b1);
    else axi_write(sig_addr(int'(pick(SIG_NUM)), int'(pick(10))), 32'(rnd()), random_strb(), 1'b1);
    wait_idle();
  endtask

  // preload of a statistic, so that the high word and the wrap are reached in a short run
  task automatic stat_preload(int stat, logic [47:0] value);
    m_stat[stat] = value;
    for (int index = 0; index < STAT_NUM; index++) stat_force_value[index] = m_stat[index];
    force u_csr.stat_r = stat_force_value;
    #1 release u_csr.stat_r;
  endtask

  initial begin
    int seed;
    int unsigned cycles;
    seed   = 1;
    cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    watchdog = int'(cycles) + 100000;
    rng = rng ^ (64'(seed) * 64'h2545_F491_4F6C_DD1D);
    for (int bank = 0; bank < BANK_NUM; bank++) noise_until[bank] = -1;
    model_reset();
    step(2);
    reset_for(4);

    // reset values, every register and table word
    for (int word = 0; word < 8; word++) axi_read(12'(4 * word));
    for (int stat = 0; stat < 2 * STAT_NUM; stat++) axi_read(A_STAT + 12'(4 * stat));
    for (int entry = 0; entry < SIG_NUM_MAX; entry++) begin
      for (int word = 0; word < SIG_WORDS; word++) axi_read(sig_addr(entry, word));
    end

    // table writes with partial strobes, read back from the shadow
    for (int index = 0; index < 400; index++) begin
      if (pick(2) == 0)
        axi_write(sig_addr(int'(pick(32)), int'(pick(SIG_WORDS))), 32'(rnd()), random_strb());
      else axi_read(sig_addr(int'(pick(32)), int'(pick(SIG_WORDS))));
    end

    // commits with frames, CTRL writes and reads during the pending time
    sop_rate = 60;
    long_rate = 5;
    noise_rate = 4;
    ev_rate = 1;
    reader_on = 1'b1;
    for (int index = 0; index < 600; index++) random_write();
    reader_stop();

    // commit and CTRL writes against SOPs in the acceptance cycle and the two after
    sop_rate = 0;
    for (int index = 0; index < 60; index++) begin
      int unsigned delay;
      delay = pick(3);
      wait_idle();
      fork
        if (pick(2) == 0) axi_write(A_COMMIT, 32'h1, 4'hF, 1'b1);
        else axi_write(A_CTRL, {31'b0, !m_scan_reg}, 4'h1, 1'b1);
        begin
          step(int'(delay));
          sop_force = 1'b1;
        end
      join
    end
    sop_rate   = 60;

    // completion edges, for writes and commits around the completion cycle
    sop_rate   = 0;
    noise_rate = 0;
    for (int glitch = 0; glitch <= CMP_LAT; glitch++) begin
      for (int offset = -2; offset <= 2; offset++) begin
        completion_case(glitch, offset, 1'b0);
        completion_case(glitch, offset, 1'b1);
      end
    end

    // earliest completion and a frame held to the longest lifetime
    for (int index = 0; index < 4; index++) begin
      wait_idle();
      step(CMP_LAT + 1);
      axi_write(A_COMMIT, 32'h1, 4'hF, 1'b1);
    end
    wait_idle();
    force_len = LONG_FRAME;
    sop_force = 1'b1;
    axi_write(A_COMMIT, 32'h1, 4'hF, 1'b1);
    force_len = -1;
    reader_on = 1'b1;
    while (commit_pending) axi_write(sig_addr(int'(pick(SIG_NUM)), 0), 32'(rnd()), 4'hF);
    reader_stop();

    // epoch wrap with quick commits and table writes in between
    for (int index = 0; index < 270; index++) begin
      wait_idle();
      axi_write(sig_addr(int'(pick(SIG_NUM)), int'(pick(10))), 32'(rnd()), random_strb());
      axi_write(A_COMMIT, 32'h1, 4'hF);
    end

    // statistics, clear against events and high words
    ev_rate = 2;
    stat_preload(STAT_FRAMES, 48'h0000_FFFF_FFF0);
    stat_preload(STAT_LOST, 48'hFFFF_FFFF_FFF8);
    for (int index = 0; index < 80; index++) begin
      int stat;
      stat = int'(pick(STAT_NUM));
      if (pick(6) == 0) stat_preload(stat, {16'(rnd()), 32'hFFFF_FFF0 | 32'(pick(16))});
      axi_read(A_STAT + 12'(8 * stat));
      step(int'(pick(4)));
      axi_read(A_STAT + 12'(8 * stat + 4));
      if (pick(8) == 0) axi_write(A_CTRL, 32'h2 | 32'(m_scan_reg), 4'h1);
    end

    // signature counters, high latch and clears
    for (int index = 0; index < 120; index++) begin
      int count;
      count = int'(pick(SIG_NUM_MAX));
      if (pick(3) == 0) acc_count[count] = {16'(rnd()), 32'hFFFF_FFF8 | 32'(pick(8))};
      axi_read(A_COUNT + 12'(8 * count));
      step(int'(pick(6)));
      axi_read(A_COUNT + 12'(8 * count + 4));
      if (pick(4) == 0)
        axi_write(A_COUNT + 12'(8 * count + 4 * pick(2)), 32'(rnd()), random_strb());
      if (pick(16) == 0) axi_write(A_CTRL, 32'h2, 4'h1);
    end

    // interrupts, clears against events
    axi_write(A_IRQ_ENABLE, 32'h1F, 4'hF);
    for (int index = 0; index < 200; index++) begin
      if (pick(3) == 0) axi_write(A_IRQ_STATUS, 32'(rnd()), random_strb());
      else if (pick(3) == 0) axi_write(A_IRQ_ENABLE, 32'(rnd()), random_strb());
      else if (pick(2) == 0) axi_write(A_COMMIT, 32'h1, 4'h1);
      else axi_read(A_IRQ_STATUS);
    end

    // reset in mid-traffic, with requests held across reset
    sop_rate   = 50;
    long_rate  = 10;
    noise_rate = 4;
    for (int index = 0; index < 16; index++) begin
      logic [31:0] data;
      data = 32'(rnd());
      reader_on = 1'b1;
      repeat (20 + int'(pick(20))) random_write();
      if (index % 2 == 0) begin
        axi_write(A_COMMIT, 32'h1, 4'h1, 1'b1);
        step(int'(pick(8)));
      end
      reader_stop();
      case (index % 4)
        0: begin
          // request cut by reset before its handshake
          fork
            reset_for(1 + int'(pick(4)));
            axi_write(sig_addr(0, 8), 32'h0000_0301, 4'hF, 1'b1);
          join
        end
        1: begin
          // write and read responses outstanding when reset starts
          awaddr  = A_IRQ_ENABLE;
          wdata   = 32'h1F;
          wstrb   = 4'hF;
          araddr  = A_ID;
          awvalid = 1'b1;
          wvalid  = 1'b1;
          arvalid = 1'b1;
          step(2);
          awvalid = 1'b0;
          wvalid  = 1'b0;
          arvalid = 1'b0;
          step(int'(pick(3)));
          reset_for(1 + int'(pick(3)));
        end
        2: begin
          // ready outputs high when reset starts, requests held through it
          awaddr  = sig_addr(1, 9);
          wdata   = data;
          wstrb   = 4'hF;
          araddr  = sig_addr(1, 9);
          awvalid = 1'b1;
          wvalid  = 1'b1;
          arvalid = 1'b1;
          step();
          reset_for(1 + int'(pick(3)));
        end
        default: begin
          // requests raised with reset and held through it
          awaddr  = sig_addr(1, 9);
          wdata   = data;
          wstrb   = 4'hF;
          araddr  = sig_addr(1, 9);
          awvalid = 1'b1;
          wvalid  = 1'b1;
          arvalid = 1'b1;
          reset_for(1 + int'(pick(3)));
        end
      endcase

      // access in the first cycle after reset
      fork
        axi_write(sig_addr(1, 9), data, 4'hF, 1'b1);
        axi_read(sig_addr(1, 9));
      join
    end

    // random traffic to the cycle budget
    ev_rate   = 1;
    reader_on = 1'b1;
    while (cycle < int'(cycles)) begin
      random_write();
      if (pick(400) == 0) reset_for(1 + int'(pick(3)));
    end
    reader_stop();
    sop_rate   = 0;
    noise_rate = 0;
    wait_idle();
    step(4);

    if (exp_bresp.size() != 0 || exp_rdata.size() != 0) fail("responses outstanding at the end");
    if (n_done_earliest == 0) fail("no completion two cycles after acceptance");
    if (n_done_edge == 0) fail("no completion right after a busy cycle at the window edge");
    if (n_done_late == 0) fail("no completion after a frame of the longest lifetime");
    if (n_refuse_at_done == 0) fail("no table write in a completion cycle");
    if (n_commit_at_done == 0) fail("no commit in a completion cycle");
    if (n_write_after_done == 0) fail("no table write right after completion");
    if (n_commit_after_done == 0) fail("no commit right after completion");
    if (n_read_pending == 0) fail("no table read while pending");
    if (n_sop_at_accept == 0 || n_sop_after_accept == 0) fail("no SOP next to a commit");
    if (n_sop_at_ctrl == 0 || n_sop_after_ctrl == 0) fail("no SOP next to a CTRL write");
    if (n_partial == 0) fail("no partial table write");
    if (n_clear_event == 0) fail("no STATS_CLEAR with an event");
    if (n_w1c_event == 0) fail("no IRQ_STATUS clear with an event");
    if (n_count_carry == 0) fail("no counter high word that moved after its latch");
    if (n_stat_high == 0) fail("no statistic with a high word");
    if (n_rw_same == 0) fail("no read and write of one register in one cycle");
    if (n_reset_pending == 0) fail("no reset while a commit was pending");
    if (n_first_access == 0) fail("no access in the first cycle after reset");
    if (n_first_sop == 0) fail("no SOP in the first cycle after reset");
    if (n_epoch_wrap == 0) fail("no epoch wrap");
    if (n_irq == 0) fail("o_irq never high");

    $display("signatures %0d, cycles %0d, frames %0d, commits %0d, completions %0d", SIG_NUM,
             cycle, n_frames_checked, n_commits, n_done);
    $display("reads %0d, writes %0d, partial table writes %0d, counter clears %0d", n_reads,
             n_writes, n_partial, n_count_clear);
    $display("refused: writes %0d (%0d at completion), commits %0d (%0d at completion)",
             n_refuse_write, n_refuse_at_done, n_refuse_commit, n_commit_at_done);
    $display(
        "completions: earliest %0d, at the window edge %0d, late %0d; SOP at/after commit %0d/%0d",
        n_done_earliest, n_done_edge, n_done_late, n_sop_at_accept, n_sop_after_accept);
    $display("errors %0d", errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
