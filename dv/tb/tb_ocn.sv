`timescale 1ns / 1ps

module tb_ocn;
  import ocn_pkg::*;
  import tb_ocn_check_pkg::*;
  import tb_ocn_pkg::*;

  parameter bit SGL_EN = 1'b1;
  parameter bit PI_EN = 1'b1;
  parameter bit VIRT_EN = 1'b1;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = !clk;

  tb_ocn_sys_if sys (.clk(clk));
  tb_ocn_axi_if host_if (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  tb_ocn_axi_if buf_if (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  tb_ocn_bar_if bar_if (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  tb_ocn_fw_if fw_if (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  tb_ocn_be_if be_if (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );

  assign host_if.host_port = 1'b1;
  assign buf_if.host_port  = 1'b0;

  // narrower block ports, widened onto the shared interface
  logic [HOST_ID_W-1:0] host_awid;
  logic [HOST_ID_W-1:0] host_arid;
  logic [BUF_ID_W-1:0] buf_awid;
  logic [BUF_ID_W-1:0] buf_arid;
  baddr_t buf_awaddr;
  baddr_t buf_araddr;

  assign host_if.awid  = 8'(host_awid);
  assign host_if.arid  = 8'(host_arid);
  assign buf_if.awid   = 8'(buf_awid);
  assign buf_if.arid   = 8'(buf_arid);
  assign buf_if.awaddr = 64'(buf_awaddr);
  assign buf_if.araddr = 64'(buf_araddr);
  assign buf_if.awuser = '0;
  assign buf_if.aruser = '0;

  ocn_top #(
      .SGL_EN (SGL_EN),
      .PI_EN  (PI_EN),
      .VIRT_EN(VIRT_EN)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (sys.rst_n),
      .i_bar_awvalid     (bar_if.awvalid),
      .o_bar_awready     (bar_if.awready),
      .i_bar_awid        (bar_if.awid),
      .i_bar_awaddr      (bar_if.awaddr),
      .i_bar_awlen       (bar_if.awlen),
      .i_bar_awsize      (bar_if.awsize),
      .i_bar_awburst     (bar_if.awburst),
      .i_bar_wvalid      (bar_if.wvalid),
      .o_bar_wready      (bar_if.wready),
      .i_bar_wdata       (bar_if.wdata),
      .i_bar_wstrb       (bar_if.wstrb),
      .i_bar_wlast       (bar_if.wlast),
      .o_bar_bvalid      (bar_if.bvalid),
      .i_bar_bready      (bar_if.bready),
      .o_bar_bid         (bar_if.bid),
      .o_bar_bresp       (bar_if.bresp),
      .i_bar_arvalid     (bar_if.arvalid),
      .o_bar_arready     (bar_if.arready),
      .i_bar_arid        (bar_if.arid),
      .i_bar_araddr      (bar_if.araddr),
      .i_bar_arlen       (bar_if.arlen),
      .i_bar_arsize      (bar_if.arsize),
      .i_bar_arburst     (bar_if.arburst),
      .o_bar_rvalid      (bar_if.rvalid),
      .i_bar_rready      (bar_if.rready),
      .o_bar_rid         (bar_if.rid),
      .o_bar_rdata       (bar_if.rdata),
      .o_bar_rresp       (bar_if.rresp),
      .o_bar_rlast       (bar_if.rlast),
      .o_host_awvalid    (host_if.awvalid),
      .i_host_awready    (host_if.awready),
      .o_host_awid       (host_awid),
      .o_host_awaddr     (host_if.awaddr),
      .o_host_awlen      (host_if.awlen),
      .o_host_awsize     (host_if.awsize),
      .o_host_awburst    (host_if.awburst),
      .o_host_awuser     (host_if.awuser),
      .o_host_wvalid     (host_if.wvalid),
      .i_host_wready     (host_if.wready),
      .o_host_wdata      (host_if.wdata),
      .o_host_wstrb      (host_if.wstrb),
      .o_host_wlast      (host_if.wlast),
      .i_host_bvalid     (host_if.bvalid),
      .o_host_bready     (host_if.bready),
      .i_host_bid        (host_if.bid[HOST_ID_W-1:0]),
      .i_host_bresp      (host_if.bresp),
      .o_host_arvalid    (host_if.arvalid),
      .i_host_arready    (host_if.arready),
      .o_host_arid       (host_arid),
      .o_host_araddr     (host_if.araddr),
      .o_host_arlen      (host_if.arlen),
      .o_host_arsize     (host_if.arsize),
      .o_host_arburst    (host_if.arburst),
      .o_host_aruser     (host_if.aruser),
      .i_host_rvalid     (host_if.rvalid),
      .o_host_rready     (host_if.rready),
      .i_host_rid        (host_if.rid[HOST_ID_W-1:0]),
      .i_host_rdata      (host_if.rdata),
      .i_host_rresp      (host_if.rresp),
      .i_host_rlast      (host_if.rlast),
      .o_buf_awvalid     (buf_if.awvalid),
      .i_buf_awready     (buf_if.awready),
      .o_buf_awid        (buf_awid),
      .o_buf_awaddr      (buf_awaddr),
      .o_buf_awlen       (buf_if.awlen),
      .o_buf_awsize      (buf_if.awsize),
      .o_buf_awburst     (buf_if.awburst),
      .o_buf_wvalid      (buf_if.wvalid),
      .i_buf_wready      (buf_if.wready),
      .o_buf_wdata       (buf_if.wdata),
      .o_buf_wstrb       (buf_if.wstrb),
      .o_buf_wlast       (buf_if.wlast),
      .i_buf_bvalid      (buf_if.bvalid),
      .o_buf_bready      (buf_if.bready),
      .i_buf_bid         (buf_if.bid[BUF_ID_W-1:0]),
      .i_buf_bresp       (buf_if.bresp),
      .o_buf_arvalid     (buf_if.arvalid),
      .i_buf_arready     (buf_if.arready),
      .o_buf_arid        (buf_arid),
      .o_buf_araddr      (buf_araddr),
      .o_buf_arlen       (buf_if.arlen),
      .o_buf_arsize      (buf_if.arsize),
      .o_buf_arburst     (buf_if.arburst),
      .i_buf_rvalid      (buf_if.rvalid),
      .o_buf_rready      (buf_if.rready),
      .i_buf_rid         (buf_if.rid[BUF_ID_W-1:0]),
      .i_buf_rdata       (buf_if.rdata),
      .i_buf_rresp       (buf_if.rresp),
      .i_buf_rlast       (buf_if.rlast),
      .o_fw_adm_valid    (fw_if.adm_valid),
      .i_fw_adm_ready    (fw_if.adm_ready),
      .o_fw_adm          (fw_if.adm),
      .i_fw_ctl_valid    (fw_if.ctl_valid),
      .o_fw_ctl_ready    (fw_if.ctl_ready),
      .i_fw_ctl          (fw_if.ctl),
      .o_fw_ctl_rsp_valid(fw_if.ctl_rsp_valid),
      .i_fw_ctl_rsp_ready(fw_if.ctl_rsp_ready),
      .o_fw_ctl_rsp      (fw_if.ctl_rsp),
      .i_fw_xfer_valid   (fw_if.xfer_valid),
      .o_fw_xfer_ready   (fw_if.xfer_ready),
      .i_fw_xfer         (fw_if.xfer),
      .o_fw_done_valid   (fw_if.done_valid),
      .i_fw_done_ready   (fw_if.done_ready),
      .o_fw_done         (fw_if.done),
      .o_fw_evt_valid    (fw_if.evt_valid),
      .i_fw_evt_ready    (fw_if.evt_ready),
      .o_fw_evt          (fw_if.evt),
      .o_be_cmd_valid    (be_if.cmd_valid),
      .i_be_cmd_ready    (be_if.cmd_ready),
      .o_be_cmd          (be_if.cmd),
      .i_be_xfer_valid   (be_if.xfer_valid),
      .o_be_xfer_ready   (be_if.xfer_ready),
      .i_be_xfer         (be_if.xfer),
      .o_be_done_valid   (be_if.done_valid),
      .i_be_done_ready   (be_if.done_ready),
      .o_be_done         (be_if.done),
      .i_msix_en         (sys.msix_en),
      .i_func_mask       (sys.func_mask)
  );

  `include "tb_ocn_tests_perf.svh"
  `include "tb_ocn_tests_reset.svh"
  `include "tb_ocn_tests_order.svh"
  `include "tb_ocn_tests_service.svh"
  `include "tb_ocn_tests_bar.svh"
  `include "tb_ocn_tests_ports.svh"
  `include "tb_ocn_tests_paths.svh"
  `include "tb_ocn_tests_unmask.svh"
  `include "tb_ocn_tests_pressure.svh"

  tb_ocn_env env;
  tb_ocn_tests tests;
  tb_ocn_tests_perf perf_tests;
  tb_ocn_tests_reset reset_tests;
  tb_ocn_tests_order order_tests;
  tb_ocn_tests_service service_tests;
  tb_ocn_tests_bar bar_tests;
  tb_ocn_tests_ports port_tests;
  tb_ocn_tests_paths paths_tests;
  tb_ocn_tests_unmask unmask_tests;
  tb_ocn_tests_pressure pressure_tests;
  tb_ocn_tests_sgl_pi sgl_pi_tests;
  bit reported = 1'b0;

  function automatic void report();
    if (reported) return;
    reported = 1'b1;
    if (tb_ocn_check_pkg::failed) $display("TEST FAILED: %s", tb_ocn_check_pkg::fail_text);
    else $display("TEST PASSED");
    $finish;
  endfunction

  always @(posedge clk) begin
    if (env != null) begin
      env.tick();
      if (tb_ocn_check_pkg::failed) report();
    end
  end

  initial begin
    string name;
    int latency;
    int jitter;
    int stall;
    int verbose;
    longint limit;
    sys.rst_n = 1'b0;
    sys.msix_en = '1;
    sys.func_mask = '0;
    if (!$value$plusargs("TEST=%s", name) && !$value$plusargs("test=%s", name)) name = "";
    if (!$value$plusargs("HOST_LAT=%d", latency)) latency = 533;
    if (!$value$plusargs("HOST_JITTER=%d", jitter)) jitter = 25;
    if (!$value$plusargs("STALL=%d", stall)) stall = 10;
    if (!$value$plusargs("MODEL_VERBOSE=%d", verbose)) verbose = 0;
    ocn_model_sizes(NUM_FUNC, NUM_IOQ, NUM_VEC, NUM_NS, NUM_TAG, FETCH_RD_SLOTS, DATA_RD_SLOTS);
    ocn_model_init(int'(SGL_EN), int'(PI_EN), int'(VIRT_EN));
    ocn_model_set_verbose(verbose);
    env = new(sys, host_if, buf_if, bar_if, fw_if, be_if, latency, jitter);
    env.set_stall(stall);
    if ($value$plusargs("WATCHDOG=%d", limit)) env.watchdog = limit;
    tests = new(env);
    perf_tests = new(env);
    reset_tests = new(env);
    order_tests = new(env);
    service_tests = new(env);
    bar_tests = new(env);
    port_tests = new(env);
    port_tests.virt_en = VIRT_EN;
    paths_tests = new(env);
    unmask_tests = new(env);
    unmask_tests.virt_en = VIRT_EN;
    sgl_pi_tests = new(env);
    sgl_pi_tests.sgl_en = SGL_EN;
    sgl_pi_tests.pi_en = PI_EN;
    $display("tb: test %s, host latency %0d +-%0d%%, stall %0d%%", name, latency, jitter, stall);

    repeat (20) @(posedge clk);
    sys.rst_n <= 1'b1;
    @(posedge clk);
    begin
      bit known;
      perf_tests.run_perf(name, known);
      if (!known) sgl_pi_tests.run_named(name, known);
      if (!known) begin
        if (reset_tests.owns(name)) reset_tests.run_reset(name);
        else if (order_tests.owns_order(name)) order_tests.run_order(name);
        else if (service_tests.owns_service(name)) service_tests.run_service(name);
        else if (bar_tests.owns_bar(name)) bar_tests.run_bar(name);
        else if (port_tests.owns_ports(name)) port_tests.run_ports(name);
        else if (paths_tests.owns_paths(name)) paths_tests.run_paths(name);
        else if (unmask_tests.owns_unmask(name)) unmask_tests.run_unmask(name);
        else if (tb_ocn_tests_pressure::owns_pressure(name)) begin
          // built here, so that the random draws of the other tests stay as they were
          pressure_tests = new(env);
          pressure_tests.virt_en = VIRT_EN;
          pressure_tests.run_pressure(name);
        end
        else tests.run(name);
      end
    end
    if (!tb_ocn_check_pkg::failed) env.final_check();
    report();
  end

endmodule
