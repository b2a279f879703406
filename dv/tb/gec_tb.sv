module gec_tb
  import gec_pkg::*;
  import gec_env_pkg::*;
  import gec_tb_pkg::*;
  import gec_tests_pkg::*;
  import gec_sys_tests_pkg::*;
#(
    parameter int STAGE_NUM = STAGE_MAX,
    parameter int JT_NUM = JT_MAX,
    parameter int UC_NUM = UC_MAX,
    parameter int CRIT_PER_BANK = CRIT_PER_BANK_MAX,
    parameter int RULE_NUM = RULE_MAX,
    parameter int HQ_NUM = HQ_DEPTH
);

  int                                     cycle_limit = 20_000_000;

  logic                                   clk = 1'b0;
  logic                                   rst_n = 1'b0;
  logic [      SEG_NUM-1:0]               seg_valid = '0;
  logic [      SEG_NUM-1:0][   SEG_W-1:0] seg_data;
  logic [      SEG_NUM-1:0]               seg_sop;
  logic [      SEG_NUM-1:0]               seg_eop;
  logic [      SEG_NUM-1:0][ EMPTY_W-1:0] seg_empty;
  logic [      SEG_NUM-1:0]               seg_err;
  logic [      SEG_NUM-1:0][HANDLE_W-1:0] seg_handle;
  logic                                   axis_tvalid;
  logic                                   axis_tready;
  logic [  AXIS_DATA_W-1:0]               axis_tdata;
  logic [  AXIS_KEEP_W-1:0]               axis_tkeep;
  logic                                   axis_tlast;
  logic                                   axil_awvalid = 1'b0;
  logic                                   axil_awready;
  logic [  AXIL_ADDR_W-1:0]               axil_awaddr;
  logic                                   axil_wvalid = 1'b0;
  logic                                   axil_wready;
  logic [  AXIL_DATA_W-1:0]               axil_wdata;
  logic [AXIL_DATA_W/8-1:0]               axil_wstrb;
  logic                                   axil_bvalid;
  logic                                   axil_bready;
  logic [              1:0]               axil_bresp;
  logic                                   axil_arvalid = 1'b0;
  logic                                   axil_arready;
  logic [  AXIL_ADDR_W-1:0]               axil_araddr;
  logic                                   axil_rvalid;
  logic                                   axil_rready;
  logic [  AXIL_DATA_W-1:0]               axil_rdata;
  logic [              1:0]               axil_rresp;
  logic                                   irq;

  gec_top #(
      .STAGE_NUM    (STAGE_NUM),
      .JT_NUM       (JT_NUM),
      .UC_NUM       (UC_NUM),
      .CRIT_PER_BANK(CRIT_PER_BANK),
      .RULE_NUM     (RULE_NUM),
      .HQ_NUM       (HQ_NUM)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_seg_valid   (seg_valid),
      .i_seg_data    (seg_data),
      .i_seg_sop     (seg_sop),
      .i_seg_eop     (seg_eop),
      .i_seg_empty   (seg_empty),
      .i_seg_err     (seg_err),
      .i_seg_handle  (seg_handle),
      .o_axis_tvalid (axis_tvalid),
      .i_axis_tready (axis_tready),
      .o_axis_tdata  (axis_tdata),
      .o_axis_tkeep  (axis_tkeep),
      .o_axis_tlast  (axis_tlast),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_irq         (irq)
  );

  // 333 MHz
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  gec_handles   handles = new();
  gec_model     model = new(STAGE_NUM, JT_NUM, UC_NUM, CRIT_PER_BANK, RULE_NUM, HQ_NUM);
  gec_mac       mac = new(handles);
  gec_consumer  cons = new();
  gec_host      host = new();
  gec_api       api = new(host, model);
  gec_meter     meter = new();
  gec_sys_tests tests = new(api, mac, cons, handles, meter);

  int           cyc;
  bit           mac_on = 1;
  bus_t         script_q                                                                [$];
  string        test_name;

  // drivers and monitors, once per cycle
  initial begin : cycle_loop
    bus_t      bus;
    host_drv_t drv;
    port_t     p;
    bit        was_reset;
    forever begin
      @(negedge clk);
      cyc++;
      api.cyc = cyc;
      ->api.tick;
      rst_n = api.rst_hold == 0;
      api.rst_n = rst_n;
      if (api.rst_hold > 0) api.rst_hold--;
      if (!rst_n) begin
        if (!was_reset) host.reset();
        drv = '0;
      end else begin
        drv = host.step(
            axil_awready,
            axil_wready,
            axil_bvalid,
            axil_bresp,
            axil_arready,
            axil_rvalid,
            axil_rdata,
            axil_rresp
        );
      end
      was_reset = !rst_n;
      if (api.arm_on_cmd && host.wr_complete_now && host.wr_complete_addr == REG_CMD) begin
        script_q = api.armed_q;
        api.arm_on_cmd = 0;
      end
      if (api.mac_gate_reset && !rst_n) bus = mac.idle();
      else if (api.inject_q.size() > 0) begin
        bus = api.inject_q.pop_front();
        void'(mac.idle());
      end else if (script_q.size() > 0) begin
        bus = script_q.pop_front();
        void'(mac.idle());
      end else bus = mac_on ? mac.next() : mac.idle();
      seg_valid = bus.valid;
      seg_data = bus.data;
      seg_sop = bus.sop;
      seg_eop = bus.eop;
      seg_empty = bus.empty;
      seg_err = bus.err;
      seg_handle = bus.handle;
      axis_tready = cons.next();
      axil_awvalid = drv.awvalid;
      axil_awaddr = drv.awaddr;
      axil_wvalid = drv.wvalid;
      axil_wdata = drv.wdata;
      axil_wstrb = drv.wstrb;
      axil_bready = drv.bready;
      axil_arvalid = drv.arvalid;
      axil_araddr = drv.araddr;
      axil_rready = drv.rready;

      p.rst_n = rst_n;
      p.seg_valid = seg_valid;
      p.seg_data = seg_data;
      p.seg_sop = seg_sop;
      p.seg_eop = seg_eop;
      p.seg_empty = seg_empty;
      p.seg_err = seg_err;
      p.seg_handle = seg_handle;
      p.tvalid = axis_tvalid;
      p.tready = axis_tready;
      p.tdata = axis_tdata;
      p.tkeep = axis_tkeep;
      p.tlast = axis_tlast;
      p.awvalid = axil_awvalid;
      p.awready = axil_awready;
      p.awaddr = axil_awaddr;
      p.wvalid = axil_wvalid;
      p.wready = axil_wready;
      p.wdata = axil_wdata;
      p.wstrb = axil_wstrb;
      p.bvalid = axil_bvalid;
      p.bready = axil_bready;
      p.bresp = axil_bresp;
      p.arvalid = axil_arvalid;
      p.arready = axil_arready;
      p.araddr = axil_araddr;
      p.rvalid = axil_rvalid;
      p.rready = axil_rready;
      p.rdata = axil_rdata;
      p.rresp = axil_rresp;
      p.irq = irq;
      model.observe(p);
      api.irq = irq;
      if (!rst_n) meter.clear();
      else begin
        meter.out(axis_tvalid, axis_tready, axis_tdata, axis_tkeep, cyc);
        meter.bus(bus, cyc);
      end

      // handles come back in descriptors, or lost or dropped by the model
      if (rst_n && axis_tvalid === 1'b1 && axis_tready)
        for (int i = 0; i < DESC_SLOTS; i++)
        if (axis_tkeep[32*i] === 1'b1) handles.give_back(axis_tdata[DESC_W*i+:HANDLE_W], "desc");
      while (model.lost_handles.size() > 0)
      handles.give_back(model.lost_handles.pop_front(), "lost");
      while (model.drop_handles.size() > 0) begin
        logic [HANDLE_W-1:0] h;
        h = model.drop_handles.pop_front();
        if (handles.out.exists(int'(h))) handles.give_back(h, "drop");
      end

      if (cyc > cycle_limit) begin
        $display("ERROR cycle limit reached");
        model.flush();
        $display("TEST %s FAIL", test_name);
        $finish;
      end
    end
  end

  // The cycle loop reads the outputs in the same step in which it drives i_rst_n, before the
  // outputs that i_rst_n gates have followed it. They are read again once settled, so that the
  // model checks them in the first cycle of reset as well.
  initial begin : settle_loop
    port_t p;
    forever begin
      @(negedge clk);
      #1;
      p = '0;
      p.tvalid = axis_tvalid;
      p.awready = axil_awready;
      p.wready = axil_wready;
      p.arready = axil_arready;
      p.bvalid = axil_bvalid;
      p.rvalid = axil_rvalid;
      p.irq = irq;
      model.settle_outputs(p);
    end
  end

  // command trace from the top-level wiring, for debugging only
  bit verbose;
  initial begin
    verbose = $test$plusargs("VERBOSE");
    model.trace = verbose;
  end
  always @(posedge clk) begin
    if (verbose && rst_n) begin
      if (u_dut.tok_req)
        $display(
            "[%0d] tok_req table %0d op %0d addr %0d",
            cyc,
            u_dut.cmd.table_id,
            u_dut.cmd.op,
            u_dut.cmd.addr
        );
      if (u_dut.ptb_done) $display("[%0d] ptb_done", cyc);
      if (u_dut.crt_done) $display("[%0d] crt_done", cyc);
      if (u_dut.rul_done) $display("[%0d] rul_done", cyc);
      if (u_dut.act_done) $display("[%0d] act_done", cyc);
      if (u_dut.out_done) $display("[%0d] out_done", cyc);
      if (axil_awvalid && axil_awready) $display("[%0d] aw %03h", cyc, axil_awaddr);
      if (axil_wvalid && axil_wready) $display("[%0d] w %08h", cyc, axil_wdata);
      if (axil_bvalid && axil_bready) $display("[%0d] b %0d", cyc, axil_bresp);
    end
  end

  task automatic finish_test(bit stats = 1);
    tests.drain();
    if (stats) api.check_stats();
    api.wait_cycles(MODEL_LAG + 4);
    if (handles.out.size() != 0)
      api.error($sformatf("%0d handles never came back", handles.out.size()));
    foreach (handles.out[h]) if (verbose) $display("handle %04h outstanding", h);
    $display("frames %0d released, %0d classified, %0d with a rule, %0d lost, latency %0d to %0d",
             model.frames_released, model.frames_classified, model.frames_rule, model.frames_lost,
             model.lat_min, model.lat_max);
    if (model.errors + api.errors + handles.errors == 0) $display("TEST %s PASS", test_name);
    else
      $display(
          "TEST %s FAIL (%0d model, %0d tb, %0d handle errors)",
          test_name,
          model.errors,
          api.errors,
          handles.errors
      );
    $finish;
  endtask

  initial begin : test_main
    int seed;
    seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    void'($urandom(seed));
    while (!api.rst_n) @(api.tick);
    api.wait_cycles(2);
    tests.run_test(test_name);
    finish_test();
  end

endmodule
