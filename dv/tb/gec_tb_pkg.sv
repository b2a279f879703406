// lint cannot follow class members or narrow uses of int arguments,
// and the package holds classes named apart from the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off DECLFILENAME */
package gec_tb_pkg;
  import gec_pkg::*;
  import gec_env_pkg::*;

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

  // handle allocator
  class gec_handles;
    bit out[int];
    int errors;
    int allocated;
    int returned;
    int by_desc;
    int lost;
    // losses reported by the model are held until the stream has settled, so that the
    // handles missing from the stream are found on their own and compared with them
    bit hold_lost;
    bit lost_held[int];

    function logic [HANDLE_W-1:0] alloc();
      int h;
      do h = int'($urandom() & 32'hffff); while (out.exists(h));
      out[h] = 1;
      allocated++;
      return HANDLE_W'(h);
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 10) $display("ERROR handles: %s", msg);
    endfunction

    function void give_back(logic [HANDLE_W-1:0] h, string how);
      if (how == "lost" && hold_lost) begin
        lost_held[int'(h)] = 1;
        return;
      end
      if (!out.exists(int'(h))) begin
        error($sformatf("%s handle %h not outstanding", how, h));
        return;
      end
      out.delete(int'(h));
      if (how == "lost") lost++;
      else returned++;
      if (how == "desc") by_desc++;
    endfunction

    // every handle still out is missing from the stream and must be one the model lost
    function int settle_lost();
      int missing = out.size();
      foreach (lost_held[h])
      if (!out.exists(h)) error($sformatf("handle %h lost in the model, seen in the stream", h));
      foreach (out[h]) begin
        if (!lost_held.exists(h)) error($sformatf("handle %h missing, not lost in the model", h));
        else lost++;
      end
      out.delete();
      lost_held.delete();
      hold_lost = 0;
      return missing;
    endfunction
  endclass

  class gec_txframe;
    byte unsigned data[];
    bit err;
    logic [HANDLE_W-1:0] handle;
  endclass

  // mac paced at the line rate
  class gec_mac;
    gec_txframe txq[$];
    gec_txframe cur;
    int cur_seg;
    longint cur_wire;
    longint wire_end;
    longint cyc;
    bit pace = 1;
    int gap_pct;
    int sent;
    gec_handles handles;

    function new(gec_handles allocator);
      handles = allocator;
    endfunction

    function void send(byte unsigned data[], bit err = 0);
      gec_txframe f = new();
      f.data = data;
      f.err  = err;
      txq.push_back(f);
    endfunction

    function bit busy();
      return cur != null || txq.size() > 0;
    endfunction

    function void flush();
      txq.delete();
      cur = null;
    endfunction

    function bus_t next();
      bus_t b;
      for (int k = 0; k < SEG_NUM; k++) begin
        b.data[k] = {16{$urandom()}};
        b.handle[k] = HANDLE_W'($urandom());
        b.empty[k] = EMPTY_W'($urandom());
        b.err[k] = 1'($urandom());
      end
      b.valid = '0;
      b.sop   = '0;
      b.eop   = '0;
      for (int k = 0; k < SEG_NUM; k++) begin
        int nseg;
        if (cur == null) begin
          longint w;
          if (txq.size() == 0) break;
          w = pace ? (wire_end > cyc * LINE_BYTES_PER_CYCLE ?
              wire_end : cyc * LINE_BYTES_PER_CYCLE) : 0;
          if (pace && w / LINE_BYTES_PER_CYCLE > cyc) break;
          if (gap_pct > 0 && int'($urandom_range(99)) < gap_pct) continue;
          cur = txq.pop_front();
          cur.handle = handles.alloc();
          cur_seg = 0;
          cur_wire = w;
          wire_end = w + longint'(cur.data.size()) + WIRE_OVERHEAD;
        end
        if (pace && (cur_wire + longint'(SEG_BYTES * cur_seg)) / LINE_BYTES_PER_CYCLE > cyc) break;
        if (gap_pct > 0 && cur_seg >= 4 && int'($urandom_range(99)) < gap_pct) continue;
        nseg = (cur.data.size() + SEG_BYTES - 1) / SEG_BYTES;
        b.valid[k] = 1;
        b.sop[k] = cur_seg == 0;
        b.eop[k] = cur_seg == nseg - 1;
        for (int j = 0; j < SEG_BYTES; j++)
        if (cur_seg * SEG_BYTES + j < cur.data.size())
          b.data[k][8*j+:8] = cur.data[cur_seg*SEG_BYTES+j];
        if (b.sop[k]) b.handle[k] = cur.handle;
        if (b.eop[k]) begin
          b.empty[k] = EMPTY_W'(nseg * SEG_BYTES - cur.data.size());
          b.err[k]   = cur.err;
        end
        cur_seg++;
        if (cur_seg == nseg) begin
          cur = null;
          sent++;
        end
      end
      cyc++;
      return b;
    endfunction

    function bus_t idle();
      bus_t b = '0;
      cyc++;
      return b;
    endfunction
  endclass

  // port-level figures for the targets: ready time from the bus, latency to the first
  // cycle a descriptor is shown
  class gec_meter;
    int ready_cyc[int];
    int shown_cyc[int];
    bit open;
    int open_handle;
    int open_bytes;
    bit open_ready;
    longint frames;
    longint classified;
    longint unclassified;
    int lat_min = 1 << 30;
    int lat_max;
    int first_sop = -1;
    int last_sop;
    longint sops;
    int layers_max;
    longint layer_hist[16];
    bit keep;
    desc_t kept[int];
    bit log_taken;
    desc_t taken_desc[$];
    int taken_cyc[$];
    bit log_lat;
    int lat_ready[$];
    int lat_shown[$];
    bit log_beats;
    int beat_cyc[$];
    int beat_slots[$];
    bit beat_ready[$];

    function void clear();
      ready_cyc.delete();
      shown_cyc.delete();
      open = 0;
    endfunction

    function void bus(bus_t b, int cyc);
      for (int k = 0; k < SEG_NUM; k++) begin
        if (!b.valid[k]) continue;
        if (b.sop[k]) begin
          if (open && !open_ready) ready_cyc[open_handle] = cyc;
          open = 1;
          open_handle = int'(b.handle[k]);
          open_bytes = 0;
          open_ready = 0;
          if (first_sop < 0) first_sop = cyc;
          last_sop = cyc;
          sops++;
        end
        if (!open) continue;
        open_bytes += b.eop[k] ? SEG_BYTES - int'(b.empty[k]) : SEG_BYTES;
        if (!open_ready && (open_bytes >= WIN_BYTES || b.eop[k])) begin
          ready_cyc[open_handle] = cyc;
          open_ready = 1;
        end
        if (b.eop[k]) open = 0;
      end
    endfunction

    function void out(logic tvalid, logic tready, logic [AXIS_DATA_W-1:0] tdata,
                      logic [AXIS_KEEP_W-1:0] tkeep, int cyc);
      if (log_beats) begin
        int slots = 0;
        if (tvalid === 1'b1) for (int i = 0; i < DESC_SLOTS; i++) if (tkeep[32*i] === 1'b1) slots++;
        beat_cyc.push_back(cyc);
        beat_slots.push_back(slots);
        beat_ready.push_back(tready === 1'b1);
      end
      if (tvalid !== 1'b1) return;
      for (int i = 0; i < DESC_SLOTS; i++) begin
        desc_t d;
        int h;
        if (tkeep[32*i] !== 1'b1) continue;
        d = tdata[DESC_W*i+:DESC_W];
        h = int'(d.handle);
        if (!shown_cyc.exists(h)) shown_cyc[h] = cyc;
        if (tready !== 1'b1) continue;
        frames++;
        if (d.classified) classified++;
        else unclassified++;
        if (int'(d.layer_cnt) > layers_max) layers_max = int'(d.layer_cnt);
        layer_hist[d.layer_cnt]++;
        if (keep) kept[h] = d;
        if (log_taken) begin
          taken_desc.push_back(d);
          taken_cyc.push_back(cyc);
        end
        if (ready_cyc.exists(h)) begin
          int lat = shown_cyc[h] - ready_cyc[h];
          if (lat < lat_min) lat_min = lat;
          if (lat > lat_max) lat_max = lat;
          if (log_lat) begin
            lat_ready.push_back(ready_cyc[h]);
            lat_shown.push_back(shown_cyc[h]);
          end
          ready_cyc.delete(h);
        end
        shown_cyc.delete(h);
      end
    endfunction

    // frames per cycle between the first and the last SOP
    function real rate();
      if (last_sop <= first_sop) return 0.0;
      return real'(sops - 1) / real'(last_sop - first_sop);
    endfunction
  endclass

  // descriptor consumer
  class gec_consumer;
    int ready_pct = 100;
    int stall_left;
    int cyc;
    bit low_at[int];

    // the cycle count follows the testbench, one call per cycle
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

  // AXI4-Lite host
  class gec_axil_req;
    bit write;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [31:0] data;
    logic [3:0] strb = 4'hf;
    logic [1:0] resp;
    bit done;
  endclass

  class gec_host;
    gec_axil_req reqs[$];
    gec_axil_req cur;
    bit aw_done;
    bit w_done;
    bit ar_done;
    bit wr_complete_now;
    logic [AXIL_ADDR_W-1:0] wr_complete_addr;

    function void push(gec_axil_req r);
      reqs.push_back(r);
    endfunction

    function void reset();
      if (cur != null) begin
        cur.resp = 2'bxx;
        cur.done = 1;
      end
      cur = null;
      foreach (reqs[i]) begin
        reqs[i].resp = 2'bxx;
        reqs[i].done = 1;
      end
      reqs.delete();
    endfunction

    // drive for this cycle, then take the handshakes seen with it
    function host_drv_t step(logic awready, logic wready, logic bvalid, logic [1:0] bresp,
                             logic arready, logic rvalid, logic [31:0] rdata, logic [1:0] rresp);
      host_drv_t d = '0;
      wr_complete_now = 0;
      d.bready = 1;
      d.rready = 1;
      if (cur == null && reqs.size() > 0) begin
        cur = reqs.pop_front();
        aw_done = 0;
        w_done = 0;
        ar_done = 0;
      end
      if (cur == null) return d;
      if (cur.write) begin
        d.awvalid = !aw_done;
        d.awaddr  = cur.addr;
        d.wvalid  = !w_done;
        d.wdata   = cur.data;
        d.wstrb   = cur.strb;
        if (d.awvalid && awready) aw_done = 1;
        if (d.wvalid && wready) w_done = 1;
        if (aw_done && w_done && (d.awvalid || d.wvalid)) begin
          wr_complete_now  = 1;
          wr_complete_addr = cur.addr;
        end
        if (bvalid) begin
          cur.resp = bresp;
          cur.done = 1;
          cur = null;
        end
      end else begin
        d.arvalid = !ar_done;
        d.araddr  = cur.addr;
        if (d.arvalid && arready) ar_done = 1;
        if (rvalid) begin
          cur.data = rdata;
          cur.resp = rresp;
          cur.done = 1;
          cur = null;
        end
      end
      return d;
    endfunction
  endclass

  // host helpers for the tests, timed by the cycle loop
  class gec_api;
    event tick;
    int cyc;
    int errors;
    bit rst_n;
    int rst_hold = 4;
    bit mac_gate_reset;
    bit arm_on_cmd;
    bus_t armed_q[$];
    bus_t inject_q[$];
    logic irq;
    gec_host host;
    gec_model model;

    function new(gec_host host_bfm, gec_model ref_model);
      host  = host_bfm;
      model = ref_model;
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 20) $display("[%0d] ERROR tb: %s", cyc, msg);
    endfunction

    task automatic wait_cycles(int n);
      repeat (n) @(tick);
    endtask

    task automatic reg_write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
                             input logic [3:0] strb = 4'hf);
      gec_axil_req r = new();
      r.write = 1;
      r.addr  = addr;
      r.data  = data;
      r.strb  = strb;
      host.push(r);
      while (!r.done) @(tick);
      resp = r.resp;
    endtask

    task automatic reg_wr(logic [11:0] addr, logic [31:0] data);
      logic [1:0] resp;
      reg_write(addr, data, resp);
      if (resp !== RESP_OKAY) error($sformatf("write %03h response %b", addr, resp));
    endtask

    task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
      gec_axil_req r = new();
      r.write = 0;
      r.addr  = addr;
      host.push(r);
      while (!r.done) @(tick);
      data = r.data;
      if (r.resp !== RESP_OKAY) error($sformatf("read %03h response %b", addr, r.resp));
    endtask

    task automatic wait_not_busy();
      logic [31:0] st;
      for (int i = 0; i < 4000; i++) begin
        reg_read(REG_STATUS, st);
        if (st[0] === 1'b0) return;
      end
      error("STATUS.BUSY stuck");
    endtask

    task automatic stage(int table_id, logic [CMD_DATA_W-1:0] v);
      for (int i = 0; i < table_words(table_id); i++) reg_wr(REG_DATA + 12'(4 * i), v[32*i+:32]);
    endtask

    task automatic cmd_issue(int table_id, int op, int addr, logic [1:0] expect_resp = RESP_OKAY);
      logic [1:0] resp;
      reg_write(REG_CMD, cmd_word(table_id, op, addr), resp);
      if (resp !== expect_resp)
        error($sformatf(
              "CMD table %0d op %0d addr %0d response %b, expected %b",
              table_id,
              op,
              addr,
              resp,
              expect_resp
              ));
    endtask

    task automatic tbl_write(int table_id, int addr, logic [CMD_DATA_W-1:0] v);
      stage(table_id, v);
      cmd_issue(table_id, O_WRITE, addr);
      wait_not_busy();
    endtask

    // read an entry and compare it with the model's value at the token
    task automatic tbl_read(int table_id, int addr, int op, output logic [CMD_DATA_W-1:0] v);
      logic [31:0] w;
      v = '0;
      model.cmd_rdata.delete();
      cmd_issue(table_id, op, addr);
      wait_not_busy();
      for (int i = 0; i < table_words(table_id); i++) begin
        reg_read(REG_RDATA + 12'(4 * i), w);
        v[32*i+:32] = w;
      end
      for (int i = 0; i < 4 * MODEL_LAG && model.cmd_rdata.size() == 0; i++) @(tick);
      if (model.cmd_rdata.size() == 0) begin
        error($sformatf("model has no read result for table %0d addr %0d", table_id, addr));
      end else begin
        logic [CMD_DATA_W-1:0] e = model.cmd_rdata.pop_back();
        model.cmd_rdata.delete();
        if (v !== e)
          error($sformatf(
                "table %0d addr %0d op %0d read %h, expected %h",
                table_id,
                addr,
                op,
                v[255:0],
                e[255:0]
                ));
      end
    endtask

    task automatic tbl_check(int table_id, int addr);
      logic [CMD_DATA_W-1:0] v;
      tbl_read(table_id, addr, O_READ, v);
    endtask

    task automatic cnt_read(int rule, bit clear);
      logic [CMD_DATA_W-1:0] v;
      tbl_read(T_COUNTER, rule, clear ? O_READ_CLEAR : O_READ, v);
    endtask

    task automatic check_stats();
      logic [31:0] lo;
      logic [31:0] hi;
      for (int k = 0; k < STAT_NUM; k++) begin
        reg_read(REG_STAT + 12'(8 * k), lo);
        reg_read(REG_STAT + 12'(8 * k + 4), hi);
        if ({hi, lo} !== model.stats[k])
          error($sformatf("STAT[%0d] %0d, expected %0d", k, {hi, lo}, model.stats[k]));
      end
    endtask
  endclass

endpackage
