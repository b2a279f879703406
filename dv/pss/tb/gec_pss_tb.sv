module gec_pss_tb
  import gec_pss_pkg::*;
  import gec_pss_env_pkg::*;
  import gec_pss_tb_pkg::*;
  import gec_pss_tests_pkg::*;
#(
    parameter int SIG_NUM = SIG_NUM_MAX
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

  gec_pss_top #(
      .SIG_NUM(SIG_NUM)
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

  pss_handles  handles = new();
  pss_model    model = new(SIG_NUM);
  pss_mac      mac = new(handles);
  pss_consumer cons = new();
  pss_host     host = new();
  pss_api      api = new(host, model);
  pss_tests    tests = new(api, mac, cons, handles);

  int          cyc;
  string       test_name;

  // inputs at the falling edge, outputs read back once the reset gating has settled
  initial begin : cycle_loop
    bus_t      bus;
    host_drv_t drv;
    port_t     p;
    forever begin
      @(negedge clk);
      cyc++;
      api.cyc = cyc;
      rst_n = api.rst_hold == 0;
      api.rst_n = rst_n;
      if (api.rst_hold > 0) api.rst_hold--;
      if (!rst_n) begin
        host.reset();
        drv = '0;
      end else drv = host.drive(cyc);
      if (api.inject_q.size() > 0) begin
        bus = api.inject_q.pop_front();
        void'(mac.idle());
      end else if (api.inject_only) bus = mac.idle();
      else bus = mac.next();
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
      #1;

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
      if (rst_n) host.update(p, cyc);
      model.observe(p);

      // handles come back with their results, or lost; every handle is dropped in reset
      if (!rst_n) begin
        handles.clear();
        model.done_handles.delete();
      end
      while (model.done_handles.size() > 0) handles.give_back(model.done_handles.pop_front());
      ->api.tick;

      if (cyc > cycle_limit) begin
        $display("ERROR cycle limit reached");
        $display("TEST %s FAIL", test_name);
        $finish;
      end
    end
  end

  initial begin
    model.trace = $test$plusargs("VERBOSE");
  end

  task automatic finish_test();
    int total;
    tests.drain();
    model.flush();
    total = model.errors + api.errors + handles.errors + host.errors;
    if (handles.out.size() != 0)
      api.error($sformatf("%0d handles never came back", handles.out.size()));
    total = model.errors + api.errors + handles.errors + host.errors;
    $display(
        "results %0d, timed %0d, latency %0d to %0d (%0d to %0d with the queue empty), lost %0d",
        model.results_seen, model.results_timed, model.lat_min, model.lat_max, model.timed_lat_min,
        model.timed_lat_max, model.lost);
    if (total == 0) $display("TEST %s PASS", test_name);
    else
      $display(
          "TEST %s FAIL (%0d model, %0d tb, %0d handle, %0d host errors)",
          test_name,
          model.errors,
          api.errors,
          handles.errors,
          host.errors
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
    model.clear_figures();
    while (!api.rst_n) @(api.tick);
    api.wait_cycles(2);
    tests.run_test(test_name);
    finish_test();
  end

endmodule
