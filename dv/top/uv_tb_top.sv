// Top-level testbench of the search engine, one test per run (+test=<name>)

module uv_tb_top
  import uv_pkg::*;
  import uv_tb_pkg::*;
#(
    parameter int unsigned TbBuild = 0
);

  localparam uv_build_e Build = TbBuild ? BUILD_NUCLEOTIDE : BUILD_PROTEIN;
  localparam bit Nucleotide = TbBuild != 0;
  localparam int Pes = build_pes(Build);

  logic                      clk;
  logic                      rst_n;
  int unsigned               cycle;
  int unsigned               max_cycles;
  string                     test_name;

  // APB
  logic                      apb_psel;
  logic                      apb_penable;
  logic                      apb_pwrite;
  logic        [       11:0] apb_paddr;
  logic        [       31:0] apb_pwdata;
  logic        [        3:0] apb_pstrb;
  logic        [        2:0] apb_pprot;
  logic        [       31:0] apb_prdata;
  logic                      apb_pready;
  logic                      apb_pslverr;
  logic                      irq;

  // AXI
  logic        [ AxiIdW-1:0] awid;
  logic        [  AddrW-1:0] awaddr;
  logic        [AxiLenW-1:0] awlen;
  logic        [        2:0] awsize;
  logic        [        1:0] awburst;
  logic                      awlock;
  logic        [        3:0] awcache;
  logic        [        2:0] awprot;
  logic        [        3:0] awqos;
  logic                      awvalid;
  logic                      awready;
  logic        [  DataW-1:0] wdata;
  logic        [  StrbW-1:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic        [ AxiIdW-1:0] bid;
  logic        [        1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic        [ AxiIdW-1:0] arid;
  logic        [  AddrW-1:0] araddr;
  logic        [AxiLenW-1:0] arlen;
  logic        [        2:0] arsize;
  logic        [        1:0] arburst;
  logic                      arlock;
  logic        [        3:0] arcache;
  logic        [        2:0] arprot;
  logic        [        3:0] arqos;
  logic                      arvalid;
  logic                      arready;
  logic        [ AxiIdW-1:0] rid;
  logic        [  DataW-1:0] rdata;
  logic        [        1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;

  // Clock and reset
  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles != 0 && cycle > max_cycles) begin
      $display("%s: watchdog expired after %0d cycles", test_name, cycle);
      $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // Progress watchdog. While a job runs, an AXI handshake, an APB write or a
  // completion interrupt must come within progress_cycles, so a hung job fails
  // in seconds. APB reads do not count, because wait_done polls Q_DONE every
  // 2,000 cycles and would keep a hung job alive.
  int unsigned progress_cycles;
  int unsigned quiet_cycles;
  int unsigned quiet_longest;
  logic        irq_q;
  logic        progress;

  assign progress = (arvalid && arready) || (rvalid && rready) || (awvalid && awready) ||
      (wvalid && wready) || (bvalid && bready) ||
      (apb_psel && apb_penable && apb_pready && apb_pwrite) || (irq && !irq_q);

  always @(posedge clk) begin
    irq_q <= irq;
    if (!rst_n || !u_dut.busy || progress) quiet_cycles <= 0;
    else quiet_cycles <= quiet_cycles + 1;
    if (quiet_cycles > quiet_longest) quiet_longest <= quiet_cycles;
    if (progress_cycles != 0 && quiet_cycles >= progress_cycles) begin
      $display(
          "%s: progress watchdog expired, no AXI handshake, APB write or completion for %0d cycles while a job runs",
          test_name, quiet_cycles);
      $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed + 1);
      $fatal(1, "progress watchdog");
    end
  end

  // Block under test
  uv_swa_top #(
      .Build(Build)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_pstrb_i  (apb_pstrb),
      .apb_pprot_i  (apb_pprot),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .axi_awid_o   (awid),
      .axi_awaddr_o (awaddr),
      .axi_awlen_o  (awlen),
      .axi_awsize_o (awsize),
      .axi_awburst_o(awburst),
      .axi_awlock_o (awlock),
      .axi_awcache_o(awcache),
      .axi_awprot_o (awprot),
      .axi_awqos_o  (awqos),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o  (wdata),
      .axi_wstrb_o  (wstrb),
      .axi_wlast_o  (wlast),
      .axi_wvalid_o (wvalid),
      .axi_wready_i (wready),
      .axi_bid_i    (bid),
      .axi_bresp_i  (bresp),
      .axi_bvalid_i (bvalid),
      .axi_bready_o (bready),
      .axi_arid_o   (arid),
      .axi_araddr_o (araddr),
      .axi_arlen_o  (arlen),
      .axi_arsize_o (arsize),
      .axi_arburst_o(arburst),
      .axi_arlock_o (arlock),
      .axi_arcache_o(arcache),
      .axi_arprot_o (arprot),
      .axi_arqos_o  (arqos),
      .axi_arvalid_o(arvalid),
      .axi_arready_i(arready),
      .axi_rid_i    (rid),
      .axi_rdata_i  (rdata),
      .axi_rresp_i  (rresp),
      .axi_rlast_i  (rlast),
      .axi_rvalid_i (rvalid),
      .axi_rready_o (rready),
      .irq_o        (irq)
  );

  `include "uv_tb_memory.svh"

  // Host
  uv_apb_if apb_if (.clk_i(clk));
  uv_apb_driver host;

  assign apb_psel = apb_if.psel;
  assign apb_penable = apb_if.penable;
  assign apb_pwrite = apb_if.pwrite;
  assign apb_paddr = apb_if.paddr;
  assign apb_pwdata = apb_if.pwdata;
  assign apb_pstrb = apb_if.pstrb;
  assign apb_pprot = apb_if.pprot;
  assign apb_if.prdata = apb_prdata;
  assign apb_if.pready = apb_pready;
  assign apb_if.pslverr = apb_pslverr;
  assign apb_if.irq = irq;
  assign apb_if.rst_n = rst_n;
  assign apb_if.cycle = cycle;

  uv_apb_checker u_apb_checker (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (apb_psel),
      .penable_i(apb_penable),
      .pwrite_i (apb_pwrite),
      .paddr_i  (apb_paddr),
      .pwdata_i (apb_pwdata),
      .pstrb_i  (apb_pstrb),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  `include "uv_tb_monitor.svh"
  `include "uv_tb_coverage.svh"
  `include "uv_tb_host.svh"
  `include "uv_tb_tests.svh"

  // Test selection
  initial begin
    host = new(apb_if);
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    max_cycles = 2_000_000;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    progress_cycles = 100_000;
    void'($value$plusargs("progress_cycles=%d", progress_cycles));
    quiet_cycles = 0;
    quiet_longest = 0;
    // A real falling edge, so the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #0.2 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    select_test(test_name);
    test_go = 1'b1;
    wait (test_finished);

    repeat (20) @(posedge clk);
    check(u_apb_checker.errors == 0, $sformatf("%0d APB protocol errors", u_apb_checker.errors));
    check(host.access_errors == 0, $sformatf("%0d APB transfers without PREADY", host.access_errors
          ));
    check(axi_errors == 0, $sformatf("%0d AXI rule violations", axi_errors));
    $display("%s: longest quiet stretch %0d cycles while a job ran", test_name, quiet_longest);
    $display("%s: %0d passed, %0d failed", test_name, checks_passed, checks_failed);
    if (checks_failed != 0 || checks_passed == 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

endmodule
