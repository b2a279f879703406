// lint cannot follow class members or narrow uses of int arguments,
// and the package holds classes named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
package gec_pss_tb_pkg;
  import gec_pss_pkg::*;
  import gec_pss_env_pkg::*;

  localparam longint LINE_BYTES_PER_CYCLE = 150;
  localparam longint WIRE_OVERHEAD = 20;

  typedef struct packed {
    logic [SEG_NUM-1:0]               valid;
    logic [SEG_NUM-1:0][SEG_W-1:0]    data;
    logic [SEG_NUM-1:0]               sop;
    logic [SEG_NUM-1:0]               eop;
    logic [SEG_NUM-1:0][EMPTY_W-1:0]  empty;
    logic [SEG_NUM-1:0]               err;
    logic [SEG_NUM-1:0][HANDLE_W-1:0] handle;
  } bus_t;

  typedef struct packed {
    logic                   awvalid;
    logic [AXIL_ADDR_W-1:0] awaddr;
    logic                   wvalid;
    logic [31:0]            wdata;
    logic [3:0]             wstrb;
    logic                   bready;
    logic                   arvalid;
    logic [AXIL_ADDR_W-1:0] araddr;
    logic                   rready;
  } host_drv_t;

  // bus with every field random and no segment valid
  function automatic bus_t idle_bus();
    bus_t b;
    for (int k = 0; k < SEG_NUM; k++) begin
      b.data[k]   = {16{$urandom()}};
      b.handle[k] = HANDLE_W'($urandom());
      b.empty[k]  = EMPTY_W'($urandom());
      b.err[k]    = 1'($urandom());
    end
    b.valid = '0;
    b.sop   = '0;
    b.eop   = '0;
    return b;
  endfunction

  // handle allocator: a handle stays out until its result or its loss comes back
  class pss_handles;
    bit out[int];
    int errors;
    int allocated;
    int returned;

    function void error(string msg);
      errors++;
      if (errors <= 10) $display("ERROR handles: %s", msg);
    endfunction

    function logic [HANDLE_W-1:0] alloc();
      int h;
      do h = int'($urandom() & 32'hffff); while (out.exists(h));
      out[h] = 1;
      allocated++;
      return HANDLE_W'(h);
    endfunction

    function void reserve(logic [HANDLE_W-1:0] h);
      if (out.exists(int'(h))) error($sformatf("handle %04h reused while out", h));
      out[int'(h)] = 1;
      allocated++;
    endfunction

    function void give_back(logic [HANDLE_W-1:0] h);
      if (!out.exists(int'(h))) begin
        error($sformatf("handle %04h came back but is not out", h));
        return;
      end
      out.delete(int'(h));
      returned++;
    endfunction

    function void clear();
      out.delete();
    endfunction
  endclass

  typedef enum int {
    TX_FRAME,
    TX_STRAY,
    TX_IDLE
  } tx_kind_e;

  class pss_txframe;
    tx_kind_e                    kind             = TX_FRAME;
    byte unsigned                data         [];
    bit                          err;
    int                          cut              = -1;
    int                          count;
    bit                          fixed_handle;
    logic         [HANDLE_W-1:0] handle;
  endclass

  // MAC paced at the line rate, with optional gaps, cut frames and stray segments
  class pss_mac;
    pss_txframe txq        [$];
    pss_txframe cur;
    int         cur_seg;
    int         cur_nseg;
    longint     cur_wire;
    longint     wire_end;
    longint     cyc;
    longint     idle_until;
    bit         pace            = 1;
    int         gap_pct;
    int         sent;
    int         segments;
    pss_handles handles;
    int         first_sop       = -1;
    int         last_sop;
    longint     sops;

    function new(pss_handles allocator);
      handles = allocator;
    endfunction

    function void send(byte unsigned data[], bit err = 0);
      pss_txframe f = new();
      f.data = data;
      f.err  = err;
      txq.push_back(f);
    endfunction

    function void push(pss_txframe f);
      txq.push_back(f);
    endfunction

    function void stray(int n);
      pss_txframe f = new();
      f.kind  = TX_STRAY;
      f.count = n;
      txq.push_back(f);
    endfunction

    function void pause(int n);
      pss_txframe f = new();
      f.kind  = TX_IDLE;
      f.count = n;
      txq.push_back(f);
    endfunction

    function bit busy();
      return cur != null || txq.size() > 0 || cyc < idle_until;
    endfunction

    function void flush();
      txq.delete();
      cur = null;
    endfunction

    function void clear_rate();
      first_sop = -1;
      sops = 0;
    endfunction

    function real rate();
      if (last_sop <= first_sop) return 0.0;
      return real'(sops - 1) / real'(last_sop - first_sop);
    endfunction

    function bus_t next();
      bus_t b = idle_bus();
      if (cyc < idle_until) begin
        cyc++;
        return b;
      end
      for (int k = 0; k < SEG_NUM; k++) begin
        if (cur == null) begin
          longint w;
          if (txq.size() == 0) break;
          if (txq[0].kind == TX_IDLE) begin
            idle_until = cyc + 1 + txq[0].count;
            void'(txq.pop_front());
            break;
          end
          if (txq[0].kind == TX_STRAY) begin
            b.valid[k] = 1;
            b.eop[k]   = 1'($urandom());
            segments++;
            if (--txq[0].count <= 0) void'(txq.pop_front());
            continue;
          end
          w = pace ? (wire_end > cyc * LINE_BYTES_PER_CYCLE ?
              wire_end : cyc * LINE_BYTES_PER_CYCLE) : 0;
          if (pace && w / LINE_BYTES_PER_CYCLE > cyc) break;
          if (gap_pct > 0 && int'($urandom_range(99)) < gap_pct) continue;
          cur = txq.pop_front();
          if (cur.fixed_handle) handles.reserve(cur.handle);
          else cur.handle = handles.alloc();
          cur_seg  = 0;
          cur_nseg = (cur.data.size() + SEG_BYTES - 1) / SEG_BYTES;
          cur_wire = w;
          wire_end = w + longint'(cur.data.size()) + WIRE_OVERHEAD;
        end
        if (pace && (cur_wire + longint'(SEG_BYTES * cur_seg)) / LINE_BYTES_PER_CYCLE > cyc) break;
        if (gap_pct > 0 && cur_seg >= 1 && int'($urandom_range(99)) < gap_pct) continue;
        b.valid[k] = 1;
        b.sop[k]   = cur_seg == 0;
        b.eop[k]   = cur_seg == cur_nseg - 1 && cur.cut < 0;
        for (int j = 0; j < SEG_BYTES; j++)
        if (cur_seg * SEG_BYTES + j < cur.data.size())
          b.data[k][8*j+:8] = cur.data[cur_seg*SEG_BYTES+j];
        if (b.sop[k]) begin
          b.handle[k] = cur.handle;
          if (first_sop < 0) first_sop = int'(cyc);
          last_sop = int'(cyc);
          sops++;
        end
        if (b.eop[k]) begin
          b.empty[k] = EMPTY_W'(cur_nseg * SEG_BYTES - cur.data.size());
          b.err[k]   = cur.err;
        end
        segments++;
        cur_seg++;
        if (cur_seg == cur_nseg || cur_seg == cur.cut) begin
          cur = null;
          sent++;
        end
      end
      cyc++;
      return b;
    endfunction

    function bus_t idle();
      cyc++;
      return idle_bus();
    endfunction
  endclass

  // result consumer
  class pss_consumer;
    int ready_pct = 100;
    int stall_left;
    int cyc;
    bit low_at[int];

    function logic next();
      cyc++;
      if (low_at.exists(cyc)) begin
        low_at.delete(cyc);
        return 1'b0;
      end
      if (stall_left > 0) begin
        stall_left--;
        return 1'b0;
      end
      if (ready_pct >= 100) return 1'b1;
      return int'($urandom_range(99)) < ready_pct;
    endfunction
  endclass

  // AXI4-Lite host, one channel each way; the next request may start in the response cycle
  class pss_axil_req;
    bit write;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb = 4'hf;
    logic [1:0] resp;
    bit done;
    bit aborted;
    int not_before;
    int start = -1;
    int acc = -1;
  endclass

  class pss_host;
    pss_axil_req wq     [$];
    pss_axil_req rq     [$];
    pss_axil_req wcur;
    pss_axil_req rcur;
    pss_axil_req wait_b [$];
    pss_axil_req wait_r [$];
    int          errors;

    function void error(string msg);
      errors++;
      if (errors <= 10) $display("ERROR host: %s", msg);
    endfunction

    function void push(pss_axil_req r);
      if (r.write) wq.push_back(r);
      else rq.push_back(r);
    endfunction

    function void abort(pss_axil_req r);
      if (r == null) return;
      r.resp = 2'bxx;
      r.aborted = 1;
      r.done = 1;
    endfunction

    function void reset();
      abort(wcur);
      abort(rcur);
      foreach (wq[i]) abort(wq[i]);
      foreach (rq[i]) abort(rq[i]);
      foreach (wait_b[i]) abort(wait_b[i]);
      foreach (wait_r[i]) abort(wait_r[i]);
      wcur = null;
      rcur = null;
      wq.delete();
      rq.delete();
      wait_b.delete();
      wait_r.delete();
    endfunction

    function host_drv_t drive(int cyc);
      host_drv_t d = '0;
      d.bready = 1;
      d.rready = 1;
      if (wcur == null && wq.size() > 0 && wq[0].not_before <= cyc) begin
        wcur = wq.pop_front();
        wcur.start = cyc;
      end
      if (rcur == null && rq.size() > 0 && rq[0].not_before <= cyc) begin
        rcur = rq.pop_front();
        rcur.start = cyc;
      end
      if (wcur != null) begin
        d.awvalid = 1;
        d.awaddr  = wcur.addr;
        d.wvalid  = 1;
        d.wdata   = wcur.data;
        d.wstrb   = wcur.strb;
      end
      if (rcur != null) begin
        d.arvalid = 1;
        d.araddr  = rcur.addr;
      end
      return d;
    endfunction

    // handshakes of the cycle just driven
    function void update(port_t p, int cyc);
      if (p.bvalid === 1'b1) begin
        if (wait_b.size() == 0) error("BVALID with no write outstanding");
        else begin
          pss_axil_req r = wait_b.pop_front();
          r.resp = p.bresp;
          r.done = 1;
        end
      end
      if (p.rvalid === 1'b1) begin
        if (wait_r.size() == 0) error("RVALID with no read outstanding");
        else begin
          pss_axil_req r = wait_r.pop_front();
          r.data = p.rdata;
          r.resp = p.rresp;
          r.done = 1;
        end
      end
      if (wcur != null && p.awready === 1'b1 && p.wready === 1'b1) begin
        wcur.acc = cyc;
        if (cyc != wcur.start + 1)
          error($sformatf("write presented in %0d accepted in %0d", wcur.start, cyc));
        wait_b.push_back(wcur);
        wcur = null;
      end
      if (rcur != null && p.arready === 1'b1) begin
        rcur.acc = cyc;
        if (cyc != rcur.start + 1)
          error($sformatf("read presented in %0d accepted in %0d", rcur.start, cyc));
        wait_r.push_back(rcur);
        rcur = null;
      end
    endfunction

    function bit idle();
      return wcur == null && rcur == null && wq.size() == 0 && rq.size() == 0 &&
          wait_b.size() == 0 && wait_r.size() == 0;
    endfunction
  endclass

  // host and bus helpers for the tests, timed by the cycle loop
  class pss_api;
    event     tick;
    int       cyc;
    int       errors;
    bit       rst_n;
    int       rst_hold         = 4;
    bus_t     inject_q    [$];
    bit       inject_only;
    pss_host  host;
    pss_model model;

    function new(pss_host host_bfm, pss_model ref_model);
      host  = host_bfm;
      model = ref_model;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 30) $display("[%0d] ERROR tb: %s", cyc, msg);
    endfunction

    task automatic wait_cycles(int n);
      repeat (n) @(tick);
    endtask

    function pss_axil_req post_write(logic [11:0] addr, logic [31:0] data, int not_before = 0,
                                     logic [3:0] strb = 4'hf);
      pss_axil_req r = new();
      r.write = 1;
      r.addr = addr;
      r.data = data;
      r.strb = strb;
      r.not_before = not_before;
      host.push(r);
      return r;
    endfunction

    function pss_axil_req post_read(logic [11:0] addr, int not_before = 0);
      pss_axil_req r = new();
      r.write = 0;
      r.addr = addr;
      r.not_before = not_before;
      host.push(r);
      return r;
    endfunction

    task automatic wait_done(pss_axil_req r);
      while (!r.done) @(tick);
    endtask

    task automatic reg_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
                             input logic [3:0] strb = 4'hf);
      pss_axil_req r = post_write(addr, data, 0, strb);
      wait_done(r);
      resp = r.resp;
    endtask

    task automatic reg_wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hf);
      logic [1:0] resp;
      reg_write(addr, data, resp, strb);
      if (resp !== RESP_OKAY) error($sformatf("write %03h response %b", addr, resp));
    endtask

    task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
      pss_axil_req r = post_read(addr);
      wait_done(r);
      data = r.data;
    endtask

    // commit and poll STATUS until done; returns the acceptance cycle and the first read
    // that showed it done
    task automatic commit_wait(output int acc, output int done_read, input bit expect_ok = 1);
      logic [1:0] resp;
      pss_axil_req c = post_write(REG_COMMIT, 32'h1);
      wait_done(c);
      acc = c.acc;
      done_read = -1;
      if (expect_ok && c.resp !== RESP_OKAY) error($sformatf("COMMIT response %b", c.resp));
      for (int i = 0; i < 200; i++) begin
        pss_axil_req r = post_read(REG_STATUS);
        wait_done(r);
        if (r.aborted) return;
        if (r.data[0] === 1'b0) begin
          done_read = r.acc;
          return;
        end
      end
      error("STATUS.COMMIT_PENDING stuck");
    endtask

    task automatic poll_done();
      for (int i = 0; i < 200; i++) begin
        pss_axil_req r = post_read(REG_STATUS);
        wait_done(r);
        if (r.aborted || r.data[0] === 1'b0) return;
      end
      error("STATUS.COMMIT_PENDING stuck");
    endtask

    task automatic commit_now();
      int acc;
      int done_read;
      commit_wait(acc, done_read);
    endtask

    // signature words into the shadow bank
    task automatic sig_write(int sig, logic [SIG_BYTES-1:0][7:0] value,
                             logic [SIG_BYTES-1:0][7:0] mask, int len, bit nocase, int win_start,
                             int win_end, bit enable = 1);
      for (int w = 0; w < 4; w++) reg_wr(REG_SIG + 12'(64 * sig + 4 * w), value[4*w+:4]);
      for (int w = 0; w < 4; w++) reg_wr(REG_SIG + 12'(64 * sig + 16 + 4 * w), mask[4*w+:4]);
      reg_wr(REG_SIG + 12'(64 * sig + 32), {20'd0, 4'(len - 1), 6'd0, nocase, enable});
      reg_wr(REG_SIG + 12'(64 * sig + 36), {2'd0, 14'(win_end), 2'd0, 14'(win_start)});
    endtask

    task automatic sig_disable(int sig);
      reg_wr(REG_SIG + 12'(64 * sig + 32), 32'd0);
    endtask

    // every statistic and counter read, each checked by the model
    task automatic read_counters();
      logic [31:0] v;
      for (int k = 0; k < STATS; k++) begin
        reg_read(REG_STAT + 12'(8 * k), v);
        reg_read(REG_STAT + 12'(8 * k + 4), v);
      end
      for (int i = 0; i < SIG_COUNT; i++) begin
        reg_read(REG_SIG_COUNT + 12'(8 * i), v);
        reg_read(REG_SIG_COUNT + 12'(8 * i + 4), v);
      end
      reg_read(REG_IRQ_STATUS, v);
      reg_read(REG_STATUS, v);
    endtask

    task automatic stat_read(int k, output longint v);
      logic [31:0] lo;
      logic [31:0] hi;
      reg_read(REG_STAT + 12'(8 * k), lo);
      reg_read(REG_STAT + 12'(8 * k + 4), hi);
      v = {hi[15:0], lo};
    endtask
  endclass

endpackage
