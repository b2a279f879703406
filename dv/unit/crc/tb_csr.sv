module tb_csr;
  import gec_pkg::*;

  parameter int WRITES = 4000;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_CMD = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] A_DATA = 12'h100;
  localparam logic [11:0] A_RDATA = 12'h200;
  localparam logic [11:0] A_STAT = 12'h300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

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

  cmd_t cmd;
  logic [CMD_DATA_W-1:0] cmd_data;
  logic tok_req;
  logic ptb_done = 1'b0;
  logic [UCODE_W-1:0] ptb_rdata = '0;
  logic crt_done = 1'b0;
  logic [CRIT_W-1:0] crt_rdata = '0;
  logic rul_done = 1'b0;
  logic [RULE_W-1:0] rul_rdata = '0;
  logic act_done = 1'b0;
  logic [COUNTER_W-1:0] act_rdata = '0;
  logic out_done = 1'b0;
  logic [ACTION_W-1:0] out_rdata = '0;
  ing_ev_t ing_ev = '0;
  out_ev_t out_ev = '0;
  logic irq;

  gec_csr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axil_awvalid(awvalid),
      .o_axil_awready(awready),
      .i_axil_awaddr (awaddr),
      .i_axil_wvalid (wvalid),
      .o_axil_wready (wready),
      .i_axil_wdata  (wdata),
      .i_axil_wstrb  (wstrb),
      .o_axil_bvalid (bvalid),
      .i_axil_bready (bready),
      .o_axil_bresp  (bresp),
      .i_axil_arvalid(arvalid),
      .o_axil_arready(arready),
      .i_axil_araddr (araddr),
      .o_axil_rvalid (rvalid),
      .i_axil_rready (rready),
      .o_axil_rdata  (rdata),
      .o_axil_rresp  (rresp),
      .o_cmd         (cmd),
      .o_cmd_data    (cmd_data),
      .o_tok_req     (tok_req),
      .i_ptb_done    (ptb_done),
      .i_ptb_rdata   (ptb_rdata),
      .i_crt_done    (crt_done),
      .i_crt_rdata   (crt_rdata),
      .i_rul_done    (rul_done),
      .i_rul_rdata   (rul_rdata),
      .i_act_done    (act_done),
      .i_act_rdata   (act_rdata),
      .i_out_done    (out_done),
      .i_out_rdata   (out_rdata),
      .i_tok_exit    (ptb_done || crt_done || rul_done || act_done || out_done),
      .i_ing_ev      (ing_ev),
      .i_out_ev      (out_ev),
      .o_irq         (irq)
  );

  always #5 clk = ~clk;

  // seeded generator
  logic [63:0] rng;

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

  task automatic fail(string what);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // reference register model, written from the register map
  logic [31:0] m_data[CMD_DATA_WORDS];
  logic [31:0] m_rbuf[CMD_DATA_WORDS];
  logic [31:0] m_hold[CMD_DATA_WORDS];
  logic [31:0] m_cmd;
  logic m_busy;
  logic [6:0] m_status;
  logic [6:0] m_enable;
  logic [63:0] m_stat[STAT_NUM];
  logic [31:0] m_hi[STAT_NUM];
  logic m_tok_due;
  logic [1:0] exp_bresp[$];
  logic [31:0] exp_rdata[$];

  // coverage of requests that meet
  int n_accept[8];
  int n_refuse_busy = 0;
  int n_refuse_bad = 0;
  int n_done = 0;
  int n_rw_same = 0;
  int n_clear_event = 0;
  int n_w1c_event = 0;
  int n_done_rbuf_read = 0;
  int n_done_cmd_write = 0;
  int n_reads = 0;
  int n_writes = 0;
  int n_stat_carry = 0;
  int n_carry_read = 0;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) result[lane*8+:8] = new_value[lane*8+:8];
    end
    return result;
  endfunction

  function automatic int table_entries(int table_id);
    case (table_id)
      0: return 1;
      1: return 128;
      2: return 64;
      3: return 512;
      4: return 256;
      5: return 256;
      6: return 1;
      7: return 256;
      default: return 0;
    endcase
  endfunction

  function automatic logic cmd_ok(logic [31:0] word);
    int table_id = int'(word[3:0]);
    int op = int'(word[5:4]);
    int addr = int'(word[19:8]);
    if (addr >= table_entries(table_id)) return 1'b0;
    if (op == 3) return 1'b0;
    if (op == 2 && table_id != 7) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    if (word == A_ID) return 32'h4745_4331;
    if (word == A_VERSION) return 32'h0001_0000;
    if (word == A_STATUS) return {31'b0, m_busy};
    if (word == A_CMD) return m_cmd & 32'h000F_FF3F;
    if (word == A_IRQ_STATUS) return {25'b0, m_status};
    if (word == A_IRQ_ENABLE) return {25'b0, m_enable};
    if (word >= A_DATA && word < A_DATA + 4 * CMD_DATA_WORDS) return m_data[(word-A_DATA)/4];
    if (word >= A_RDATA && word < A_RDATA + 4 * CMD_DATA_WORDS) return m_rbuf[(word-A_RDATA)/4];
    if (word >= A_STAT && word < A_STAT + 8 * STAT_NUM) begin
      int stat = (word - A_STAT) / 8;
      return word[2] ? m_hi[stat] : m_stat[stat][31:0];
    end
    return '0;
  endfunction

  task automatic model_reset();
    for (int word = 0; word < CMD_DATA_WORDS; word++) begin
      m_data[word] = '0;
      m_rbuf[word] = '0;
    end
    for (int stat = 0; stat < STAT_NUM; stat++) begin
      m_stat[stat] = '0;
      m_hi[stat]   = '0;
    end
    m_cmd = '0;
    m_busy = 1'b0;
    m_status = '0;
    m_enable = '0;
    m_tok_due = 1'b0;
    exp_bresp.delete();
    exp_rdata.delete();
  endtask

  // monitor and model step, values of the cycle that ends at this edge
  logic aw_seen = 1'b0;
  logic w_seen = 1'b0;
  logic [11:0] aw_addr_seen;
  logic [31:0] w_data_seen;
  logic [3:0] w_strb_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid || irq) begin
        fail("handshake output or irq high in reset");
      end
      model_reset();
      aw_seen <= 1'b0;
      w_seen  <= 1'b0;
    end else begin
      model_step();
    end
  end

  task automatic model_step();
    logic [6:0] status_event = '0;
    logic [6:0] status_clear = '0;
    logic stats_clear = 1'b0;
    logic write_now;
    logic [11:0] write_addr;
    logic [31:0] write_data;
    logic [3:0] write_strb;
    logic [11:0] read_addr = '0;
    logic read_now = arvalid && arready;
    logic done_now = ptb_done || crt_done || rul_done || act_done || out_done;
    logic accept = 1'b0;
    logic [STAT_NUM-1:0][2:0] inc;

    // outputs against the model state at the start of the cycle
    if (irq != |(m_status & m_enable))
      fail($sformatf("o_irq %b, status %h enable %h", irq, m_status, m_enable));
    if (tok_req != m_tok_due) fail($sformatf("o_tok_req %b, expected %b", tok_req, m_tok_due));
    if (m_busy) begin
      if ({cmd.addr, 2'b00, cmd.op, cmd.table_id} != m_cmd[19:0]) fail("o_cmd differs from CMD");
      for (int word = 0; word < CMD_DATA_WORDS; word++) begin
        if (cmd_data[word*32+:32] != m_hold[word]) fail($sformatf("o_cmd_data word %0d", word));
      end
    end
    m_tok_due = 1'b0;

    // read request sees the state before this cycle
    if (read_now) begin
      read_addr = araddr;
      exp_rdata.push_back(model_read(araddr));
      n_reads++;
      if (araddr == A_STAT + 8 * STAT_DESC_OUT && m_stat[STAT_DESC_OUT][31:0] == '1 &&
          out_ev.desc_out != 0) begin
        n_carry_read++;
      end
      if (araddr >= A_STAT && araddr < A_STAT + 8 * STAT_NUM && !araddr[2]) begin
        m_hi[(araddr-A_STAT)/8] = m_stat[(araddr-A_STAT)/8][63:32];
        if (m_stat[(araddr-A_STAT)/8][63:32] != 0) n_stat_carry++;
      end
      if (done_now && m_busy && araddr >= A_RDATA && araddr < A_RDATA + 4 * CMD_DATA_WORDS) begin
        n_done_rbuf_read++;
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
        if (rdata != value || rresp != OKAY) begin
          fail($sformatf("rdata %h, expected %h", rdata, value));
        end
      end
    end

    // write address and data may come in either order
    write_now  = 1'b0;
    write_addr = aw_addr_seen;
    write_data = w_data_seen;
    write_strb = w_strb_seen;
    if (awvalid && awready) write_addr = awaddr;
    if (wvalid && wready) begin
      write_data = wdata;
      write_strb = wstrb;
    end
    if ((aw_seen || (awvalid && awready)) && (w_seen || (wvalid && wready))) begin
      write_now = 1'b1;
      aw_seen <= 1'b0;
      w_seen  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        aw_seen <= 1'b1;
        aw_addr_seen <= awaddr;
      end
      if (wvalid && wready) begin
        w_seen <= 1'b1;
        w_data_seen <= wdata;
        w_strb_seen <= wstrb;
      end
    end

    if (write_now) begin
      logic [11:0] word = {write_addr[11:2], 2'b00};
      logic [31:0] bits = {
        {8{write_strb[3]}}, {8{write_strb[2]}}, {8{write_strb[1]}}, {8{write_strb[0]}}
      };
      logic [1:0] resp = OKAY;
      n_writes++;
      if (read_now && ({read_addr[11:2], 2'b00} == word)) n_rw_same++;
      if (word == A_CTRL) stats_clear = write_strb[0] && write_data[0];
      if (word == A_CMD) begin
        logic [31:0] merged = merge(m_cmd, write_data, write_strb);
        if (done_now) n_done_cmd_write++;
        if (m_busy) begin
          resp = SLVERR;
          n_refuse_busy++;
        end else if (!cmd_ok(merged)) begin
          resp = SLVERR;
          n_refuse_bad++;
        end else begin
          accept = 1'b1;
          m_cmd  = merged & 32'h000F_FF3F;
          m_hold = m_data;
          n_accept[merged[3:0]]++;
        end
        if (resp == SLVERR) status_event[1] = 1'b1;
      end
      if (word == A_IRQ_STATUS) status_clear = write_data[6:0] & bits[6:0];
      if (word == A_IRQ_ENABLE) m_enable = merge({25'b0, m_enable}, write_data, write_strb);
      if (word >= A_DATA && word < A_DATA + 4 * CMD_DATA_WORDS) begin
        m_data[(word-A_DATA)/4] = merge(m_data[(word-A_DATA)/4], write_data, write_strb);
      end
      exp_bresp.push_back(resp);
    end

    // completion by the owning unit
    if (done_now) begin
      if (!m_busy) fail("done while idle");
      else begin
        logic [CMD_DATA_W-1:0] value = '0;
        case (m_cmd[3:0])
          0, 1, 2: value = CMD_DATA_W'(ptb_rdata);
          3: value = CMD_DATA_W'(crt_rdata);
          4: value = CMD_DATA_W'(rul_rdata);
          5, 7: value = CMD_DATA_W'(act_rdata);
          default: value = CMD_DATA_W'(out_rdata);
        endcase
        if (m_cmd[5:4] != 2'd1) begin
          for (int word = 0; word < CMD_DATA_WORDS; word++) m_rbuf[word] = value[word*32+:32];
        end
        m_busy = 1'b0;
        status_event[0] = 1'b1;
        n_done++;
      end
    end
    if (accept) begin
      m_busy = 1'b1;
      m_tok_due = 1'b1;
    end

    // statistics, clear first
    inc = '0;
    inc[0] = ing_ev.frames_in;
    inc[1] = out_ev.desc_out;
    inc[2] = out_ev.classified;
    inc[3] = out_ev.no_rule;
    inc[4] = ing_ev.bypass_qfull;
    inc[5] = 3'(ing_ev.bypass_age);
    inc[6] = out_ev.demoted;
    inc[7] = out_ev.lost;
    inc[8] = out_ev.exc_overrun;
    inc[9] = out_ev.exc_trunc;
    inc[10] = out_ev.exc_zero;
    inc[11] = out_ev.exc_layers;
    inc[12] = ing_ev.discard;
    inc[13] = out_ev.mac_err;
    inc[14] = out_ev.oversize;
    if (stats_clear && (inc != '0)) n_clear_event++;
    for (int stat = 0; stat < STAT_NUM; stat++) begin
      m_stat[stat] = (stats_clear ? 64'd0 : m_stat[stat]) + 64'(inc[stat]);
    end

    // sticky status, an event beats its clear
    status_event[2] = out_ev.lost != 0;
    status_event[3] = out_ev.demoted != 0;
    status_event[4] = (ing_ev.bypass_qfull != 0) || (ing_ev.bypass_age != 0);
    status_event[5] = ing_ev.discard != 0;
    status_event[6] = ing_ev.bus_error;
    if ((status_clear & status_event) != 0) n_w1c_event++;
    m_status = (m_status & ~status_clear) | status_event;
  endtask

  // host
  task automatic axi_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                           int unsigned order = 3);
    int   aw_start = 0;
    int   w_start = 0;
    logic aw_done = 1'b0;
    logic w_done = 1'b0;
    logic b_done = 1'b0;
    int   step = 0;
    if (order == 3) order = pick(3);
    if (order == 1) w_start = int'(pick(4));
    if (order == 2) aw_start = int'(pick(4));
    awaddr = addr;
    wdata  = data;
    wstrb  = strb;
    while (!(aw_done && w_done) && rst_n) begin
      awvalid = !aw_done && (step >= aw_start);
      wvalid  = !w_done && (step >= w_start);
      @(posedge clk);
      if (awvalid && awready) aw_done = 1'b1;
      if (wvalid && wready) w_done = 1'b1;
      @(negedge clk);
      step++;
    end
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!b_done && rst_n) begin
      bready = pick(3) != 0;
      @(posedge clk);
      b_done = bvalid && bready;
      @(negedge clk);
    end
    bready = 1'b0;
  endtask

  task automatic axi_read(logic [11:0] addr);
    logic r_done = 1'b0;
    araddr  = addr;
    arvalid = 1'b1;
    while (arvalid && rst_n) begin
      logic taken;
      @(posedge clk);
      taken = arready;
      @(negedge clk);
      if (taken) arvalid = 1'b0;
    end
    arvalid = 1'b0;
    while (!r_done && rst_n) begin
      rready = pick(3) != 0;
      @(posedge clk);
      r_done = rvalid && rready;
      @(negedge clk);
    end
    rready = 1'b0;
  endtask

  function automatic logic [31:0] random_cmd();
    int table_id = int'(pick(8));
    int op = int'(pick(2));
    int entries = table_entries(table_id);
    int unsigned choice;
    choice = pick(10);
    case (choice)
      0: table_id = 8 + int'(pick(8));
      1: op = 3;
      2: op = 2;
      3: return 32'(rnd());
      default: if (table_id == 7 && pick(2) == 0) op = 2;
    endcase
    return {
      12'h000,
      12'((pick(8) == 0) ? entries + int'(pick(3)) : int'(pick(entries > 0 ? entries : 1))),
      2'(rnd()),
      2'(op),
      4'(table_id)
    };
  endfunction

  function automatic logic [11:0] random_addr();
    int unsigned choice;
    choice = pick(12);
    case (choice)
      0: return A_ID;
      1: return A_VERSION;
      2: return A_CTRL;
      3: return A_STATUS;
      4: return A_CMD;
      5: return A_IRQ_STATUS;
      6: return A_IRQ_ENABLE;
      7: return A_DATA + 12'(4 * pick(CMD_DATA_WORDS + 1));
      8: return A_RDATA + 12'(4 * pick(CMD_DATA_WORDS + 1));
      9: return A_STAT + 12'(4 * pick(2 * STAT_NUM + 2));
      10: return 12'(4 * pick(1024));
      default: return A_RDATA + 12'(4 * pick(4));
    endcase
  endfunction

  task automatic random_write();
    logic [3:0] strb = (pick(3) == 0) ? 4'(rnd()) : 4'hF;
    int unsigned choice;
    choice = pick(10);
    case (choice)
      0, 1, 2: axi_write(A_DATA + 12'(4 * pick(CMD_DATA_WORDS)), 32'(rnd()), strb);
      3, 4: axi_write(A_CMD, random_cmd(), (pick(6) == 0) ? 4'(rnd()) : 4'hF);
      5: axi_write(A_IRQ_STATUS, 32'(rnd()), strb);
      6: axi_write(A_IRQ_ENABLE, 32'(rnd()), strb);
      7: axi_write(A_CTRL, 32'(rnd()), strb);
      default: axi_write(random_addr(), 32'(rnd()), strb);
    endcase
  endtask

  // owning units, one done pulse per token request
  int done_wait = -1;

  always @(negedge clk) begin
    ptb_done  <= 1'b0;
    crt_done  <= 1'b0;
    rul_done  <= 1'b0;
    act_done  <= 1'b0;
    out_done  <= 1'b0;
    ptb_rdata <= UCODE_W'({rnd(), rnd()});
    crt_rdata <= CRIT_W'({rnd(), rnd()});
    for (int word = 0; word < RULE_W / 64 + 1; word++) rul_rdata[word*64+:64] <= rnd();
    act_rdata <= {rnd(), rnd()};
    out_rdata <= rnd();
    if (!rst_n) begin
      done_wait = -1;
    end else if (tok_req) begin
      done_wait = int'(pick(10));
    end else if (done_wait > 0) begin
      done_wait--;
    end else if (done_wait == 0) begin
      done_wait = -1;
      case (cmd.table_id)
        TBL_START, TBL_JUMP, TBL_UCODE: ptb_done <= 1'b1;
        TBL_CRIT: crt_done <= 1'b1;
        TBL_RULE: rul_done <= 1'b1;
        TBL_ACTION, TBL_COUNTER: act_done <= 1'b1;
        default: out_done <= 1'b1;
      endcase
    end
  end

  // events
  logic events_on = 1'b1;
  logic one_desc = 1'b0;

  // cycle watchdog: the host must see a handshake at least this often
  localparam int WATCHDOG_CYCLES = 20000;
  int idle_cycles = 0;

  always @(posedge clk) begin
    if ((awvalid && awready) || (wvalid && wready) || (bvalid && bready) ||
        (arvalid && arready) || (rvalid && rready)) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
    if (idle_cycles > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_csr: watchdog, no handshake for %0d cycles", WATCHDOG_CYCLES);
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (one_desc) begin
      ing_ev <= '0;
      out_ev <= '0;
      out_ev.desc_out <= 3'd1;
    end else if (events_on && pick(3) == 0) begin
      ing_ev <= ing_ev_t'({
        pick(2) == 0 ? 3'(pick(5)) : 3'd0,
        pick(8) == 0 ? 3'(pick(5)) : 3'd0,
        pick(8) == 0 ? 2'(pick(3)) : 2'd0,
        pick(8) == 0 ? 3'(pick(5)) : 3'd0,
        pick(16) == 0
      });
      for (int field = 0; field < $bits(out_ev_t) / 3; field++) begin
        out_ev[field*3+:3] <= (pick(6) == 0) ? 3'(pick(5)) : 3'd0;
      end
    end else begin
      ing_ev <= '0;
      out_ev <= '0;
    end
  end

  // checks of fixed behavior, one at a time
  task automatic directed();
    // identification and reset values
    axi_read(A_ID);
    axi_read(A_VERSION);
    for (int word = 0; word < 8; word++) axi_read(12'(4 * word));
    axi_read(A_DATA);
    axi_read(A_RDATA + 12'h080);
    axi_read(12'h400);

    // staging and a command, then a second one while busy
    for (int word = 0; word < CMD_DATA_WORDS; word++)
      axi_write(A_DATA + 12'(4 * word), 32'(rnd()), 4'hF);
    axi_write(A_CMD, {12'd0, 12'd5, 4'd0, 4'd3}, 4'hF);
    axi_write(A_DATA, 32'h1234_5678, 4'hF);
    axi_write(A_CMD, {12'd0, 12'd6, 4'd1, 4'd3}, 4'hF);
    repeat (15) @(negedge clk);
    axi_read(A_STATUS);
    axi_read(A_RDATA);
    axi_read(A_IRQ_STATUS);

    // read and write of one register in one cycle
    for (int round = 0; round < 4; round++) begin
      fork
        axi_write(A_IRQ_ENABLE, 32'(rnd()), 4'hF, 0);
        axi_read(A_IRQ_ENABLE);
      join
      fork
        axi_write(A_DATA + 12'h010, 32'(rnd()), 4'hF, 0);
        axi_read(A_DATA + 12'h010);
      join
    end

    // high words after a carry, the counters preset through the hierarchy
    events_on = 1'b0;
    @(negedge clk);
    force u_dut.stat_r[STAT_DESC_OUT] = 64'h0000_0000_FFFF_FFFE;
    force u_dut.stat_r[STAT_LOST] = 64'hFFFF_FFFF_FFFF_FFFF;
    @(negedge clk);
    release u_dut.stat_r[STAT_DESC_OUT];
    release u_dut.stat_r[STAT_LOST];
    m_stat[STAT_DESC_OUT] = 64'h0000_0000_FFFF_FFFE;
    m_stat[STAT_LOST] = 64'hFFFF_FFFF_FFFF_FFFF;
    events_on = 1'b1;
    repeat (20) @(negedge clk);
    // a low word read in the cycle of the carry latches the old high word
    for (int offset = 0; offset < 6; offset++) begin
      events_on = 1'b0;
      repeat (2) @(negedge clk);
      force u_dut.stat_r[STAT_DESC_OUT] = 64'h0000_0005_FFFF_FFFF - 64'(offset);
      @(negedge clk);
      release u_dut.stat_r[STAT_DESC_OUT];
      m_stat[STAT_DESC_OUT] = 64'h0000_0005_FFFF_FFFF - 64'(offset);
      one_desc = 1'b1;
      axi_read(A_STAT + 8 * STAT_DESC_OUT);
      axi_read(A_STAT + 8 * STAT_DESC_OUT + 4);
      one_desc  = 1'b0;
      events_on = 1'b1;
    end

    for (int round = 0; round < 3; round++) begin
      axi_read(A_STAT + 8 * STAT_DESC_OUT);
      axi_read(A_STAT + 8 * STAT_DESC_OUT + 4);
      axi_read(A_STAT + 8 * STAT_LOST);
      axi_read(A_STAT + 8 * STAT_LOST + 4);
    end
  endtask

  task automatic host_traffic(int writes);
    fork
      for (int count = 0; count < writes && rst_n; count++) begin
        random_write();
        repeat (pick(3)) @(negedge clk);
      end
      for (int count = 0; count < writes && rst_n; count++) begin
        axi_read(random_addr());
        repeat (pick(3)) @(negedge clk);
      end
    join
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    model_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    directed();
    host_traffic(WRITES);

    // reset in mid-traffic, with requests pending
    fork
      host_traffic(WRITES / 8);
      begin
        repeat (200) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    awvalid = 1'b1;
    awaddr  = A_IRQ_ENABLE;
    wvalid  = 1'b1;
    wdata   = 32'h7F;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = A_ID;
    repeat (3) @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // an access in the first cycle after reset
    fork
      axi_write(A_IRQ_ENABLE, 32'h0000_007F, 4'hF, 0);
      axi_read(A_IRQ_ENABLE);
    join
    axi_read(A_IRQ_ENABLE);
    axi_read(A_STAT + 8 * STAT_FRAMES_IN);
    host_traffic(WRITES / 4);
    repeat (30) @(negedge clk);

    $display("tb_csr seed=%0d: %0d writes, %0d reads, %0d errors", seed, n_writes, n_reads, errors);
    $display(
        "  accepted per table %0d %0d %0d %0d %0d %0d %0d %0d, refused busy %0d, refused bad %0d",
        n_accept[0], n_accept[1], n_accept[2], n_accept[3], n_accept[4], n_accept[5], n_accept[6],
        n_accept[7], n_refuse_busy, n_refuse_bad);
    $display("  done %0d, read+write one register %0d, clear+event %0d, w1c+event %0d", n_done,
             n_rw_same, n_clear_event, n_w1c_event);
    $display("  done+rdata read %0d, done+cmd write %0d, high word reads after carry %0d",
             n_done_rbuf_read, n_done_cmd_write, n_stat_carry);
    $display("  low word reads in the carry cycle %0d", n_carry_read);
    if (exp_bresp.size() != 0 || exp_rdata.size() != 0) fail("responses missing at the end");
    for (int table_id = 0; table_id < 8; table_id++) begin
      if (n_accept[table_id] == 0) fail($sformatf("no command accepted for table %0d", table_id));
    end
    if (n_refuse_busy == 0 || n_refuse_bad == 0 || n_rw_same == 0 || n_clear_event == 0 ||
        n_w1c_event == 0 || n_done_rbuf_read == 0 || n_stat_carry == 0 || n_carry_read == 0) begin
      fail("a case that must meet was not reached");
    end
    if (errors != 0) $fatal(1, "FAIL tb_csr");
    $display("PASS tb_csr");
    $finish;
  end

endmodule
