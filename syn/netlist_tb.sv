// Netlist testbench: one directed search job from reset, started from X
`timescale 1ns / 1ps

module uv_netlist_tb;

  localparam int DataW = 128;
  localparam int MemoryWords = 'h4000;
  localparam int ExpectedSlots = 64;
  localparam int RingSlots = 64;
  localparam int TimeoutCycles = 400000;
  localparam int MaxErrors = 40;

  // Memory map of the job generator
  localparam logic [47:0] SqBase = 48'h1000;
  localparam logic [47:0] RingBase = 48'h2000;
  localparam logic [47:0] SpillBase = 48'h10000;
  localparam logic [47:0] ScratchBase = 48'h20000;
  localparam logic [31:0] AreaBytes = 32'h10000;

  // Registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegErrInfo = 12'h018;
  localparam logic [11:0] RegSpillLo = 12'h020;
  localparam logic [11:0] RegSpillHi = 12'h024;
  localparam logic [11:0] RegSpillSize = 12'h028;
  localparam logic [11:0] RegScrLo = 12'h030;
  localparam logic [11:0] RegScrHi = 12'h034;
  localparam logic [11:0] RegScrSize = 12'h038;
  localparam logic [11:0] RegSqBaseLo = 12'h100;
  localparam logic [11:0] RegSqBaseHi = 12'h104;
  localparam logic [11:0] RegSqSize = 12'h108;
  localparam logic [11:0] RegSqTail = 12'h10C;
  localparam logic [11:0] RegSqHead = 12'h110;
  localparam logic [11:0] RegQDone = 12'h11C;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int unsigned cycle = 0;
  int errors = 0;
  bit checking = 1'b0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  wire [31:0] apb_prdata;
  wire [31:0] port_apb_prdata;
  wire apb_pready;
  wire port_apb_pready;
  wire apb_pslverr;
  wire port_apb_pslverr;

  wire [3:0] awid;
  wire [3:0] port_awid;
  wire [47:0] awaddr;
  wire [47:0] port_awaddr;
  wire [7:0] awlen;
  wire [7:0] port_awlen;
  wire [2:0] awsize;
  wire [2:0] port_awsize;
  wire [1:0] awburst;
  wire [1:0] port_awburst;
  wire awlock;
  wire port_awlock;
  wire [3:0] awcache;
  wire [3:0] port_awcache;
  wire [2:0] awprot;
  wire [2:0] port_awprot;
  wire [3:0] awqos;
  wire [3:0] port_awqos;
  wire awvalid;
  wire port_awvalid;
  logic awready;
  wire [DataW-1:0] wdata;
  wire [DataW-1:0] port_wdata;
  wire [DataW/8-1:0] wstrb;
  wire [DataW/8-1:0] port_wstrb;
  wire wlast;
  wire port_wlast;
  wire wvalid;
  wire port_wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  wire bready;
  wire port_bready;
  wire [3:0] arid;
  wire [3:0] port_arid;
  wire [47:0] araddr;
  wire [47:0] port_araddr;
  wire [7:0] arlen;
  wire [7:0] port_arlen;
  wire [2:0] arsize;
  wire [2:0] port_arsize;
  wire [1:0] arburst;
  wire [1:0] port_arburst;
  wire arlock;
  wire port_arlock;
  wire [3:0] arcache;
  wire [3:0] port_arcache;
  wire [2:0] arprot;
  wire [2:0] port_arprot;
  wire [3:0] arqos;
  wire [3:0] port_arqos;
  wire arvalid;
  wire port_arvalid;
  logic arready;
  logic [3:0] rid;
  logic [DataW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  wire rready;
  wire port_rready;
  wire irq;
  wire port_irq;

  uv_swa_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_pstrb_i  (apb_pstrb),
      .apb_pprot_i  (3'b000),
      .apb_prdata_o (port_apb_prdata),
      .apb_pready_o (port_apb_pready),
      .apb_pslverr_o(port_apb_pslverr),
      .axi_awid_o   (port_awid),
      .axi_awaddr_o (port_awaddr),
      .axi_awlen_o  (port_awlen),
      .axi_awsize_o (port_awsize),
      .axi_awburst_o(port_awburst),
      .axi_awlock_o (port_awlock),
      .axi_awcache_o(port_awcache),
      .axi_awprot_o (port_awprot),
      .axi_awqos_o  (port_awqos),
      .axi_awvalid_o(port_awvalid),
      .axi_awready_i(awready),
      .axi_wdata_o  (port_wdata),
      .axi_wstrb_o  (port_wstrb),
      .axi_wlast_o  (port_wlast),
      .axi_wvalid_o (port_wvalid),
      .axi_wready_i (wready),
      .axi_bid_i    (bid),
      .axi_bresp_i  (bresp),
      .axi_bvalid_i (bvalid),
      .axi_bready_o (port_bready),
      .axi_arid_o   (port_arid),
      .axi_araddr_o (port_araddr),
      .axi_arlen_o  (port_arlen),
      .axi_arsize_o (port_arsize),
      .axi_arburst_o(port_arburst),
      .axi_arlock_o (port_arlock),
      .axi_arcache_o(port_arcache),
      .axi_arprot_o (port_arprot),
      .axi_arqos_o  (port_arqos),
      .axi_arvalid_o(port_arvalid),
      .axi_arready_i(arready),
      .axi_rid_i    (rid),
      .axi_rdata_i  (rdata),
      .axi_rresp_i  (rresp),
      .axi_rlast_i  (rlast),
      .axi_rvalid_i (rvalid),
      .axi_rready_o (port_rready),
      .irq_o        (port_irq)
  );

  // The netlist's flops switch in the same time step as their clock edge, so
  // the block's outputs reach the bench 1 ns late, and the bench samples them
  // as they were before the edge.
  assign #1 apb_prdata = port_apb_prdata;
  assign #1 apb_pready = port_apb_pready;
  assign #1 apb_pslverr = port_apb_pslverr;
  assign #1 awid = port_awid;
  assign #1 awaddr = port_awaddr;
  assign #1 awlen = port_awlen;
  assign #1 awsize = port_awsize;
  assign #1 awburst = port_awburst;
  assign #1 awlock = port_awlock;
  assign #1 awcache = port_awcache;
  assign #1 awprot = port_awprot;
  assign #1 awqos = port_awqos;
  assign #1 awvalid = port_awvalid;
  assign #1 wdata = port_wdata;
  assign #1 wstrb = port_wstrb;
  assign #1 wlast = port_wlast;
  assign #1 wvalid = port_wvalid;
  assign #1 bready = port_bready;
  assign #1 arid = port_arid;
  assign #1 araddr = port_araddr;
  assign #1 arlen = port_arlen;
  assign #1 arsize = port_arsize;
  assign #1 arburst = port_arburst;
  assign #1 arlock = port_arlock;
  assign #1 arcache = port_arcache;
  assign #1 arprot = port_arprot;
  assign #1 arqos = port_arqos;
  assign #1 arvalid = port_arvalid;
  assign #1 rready = port_rready;
  assign #1 irq = port_irq;

  // The RTL run of this bench picks the build with UV_TB_BUILD, while the
  // netlist has its build fixed and no parameter.
`ifdef UV_TB_BUILD
  defparam u_dut.Build = `UV_TB_BUILD;
`endif

  // A netlist that goes unknown would otherwise run into the time-out, which
  // takes hours at gate level, so the bench stops after MaxErrors errors.
  task automatic error(input string message);
    errors++;
    $display("netlist_tb: error at cycle %0d: %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("netlist_tb: FAIL, stopped after %0d errors", errors);
      $finish;
    end
  endtask

  // Memory with one read and one write burst in service at a time. Requests
  // wait in order of arrival, which AXI allows across IDs.
  logic [DataW-1:0] memory[MemoryWords];
  logic [63:0] read_queue[64];
  logic [63:0] write_queue[64];
  logic [3:0] b_queue[64];
  int read_head = 0, read_tail = 0;
  int write_head = 0, write_tail = 0;
  int b_head = 0, b_tail = 0;
  int read_beat = 0, write_beat = 0;

  function automatic int word_of(input logic [47:0] addr, input int beat);
    return int'(addr >> 4) + beat;
  endfunction

  assign arready = rst_n && (read_tail - read_head < 32);
  assign awready = rst_n && (write_tail - write_head < 32);
  assign wready = rst_n && (write_tail != write_head);
  assign bvalid = rst_n && (b_tail != b_head);
  assign bid = b_queue[b_head%64];
  assign bresp = 2'b00;
  assign rvalid = rst_n && (read_tail != read_head);
  assign rid = read_queue[read_head%64][59:56];
  assign rresp = 2'b00;
  assign rlast = rvalid && (read_beat == read_queue[read_head%64][55:48]);
  assign rdata = rvalid ? memory[word_of(read_queue[read_head%64][47:0], read_beat)] : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_head <= 0;
      read_tail <= 0;
      write_head <= 0;
      write_tail <= 0;
      b_head <= 0;
      b_tail <= 0;
      read_beat <= 0;
      write_beat <= 0;
    end else begin
      if (arvalid && arready) begin
        if (word_of(araddr, arlen) >= MemoryWords)
          error($sformatf("read past memory at %h", araddr));
        read_queue[read_tail%64] <= {arid, arlen, araddr};
        read_tail <= read_tail + 1;
      end
      if (rvalid && rready) begin
        if (rlast) begin
          read_head <= read_head + 1;
          read_beat <= 0;
        end else begin
          read_beat <= read_beat + 1;
        end
      end
      if (awvalid && awready) begin
        if (word_of(awaddr, awlen) >= MemoryWords)
          error($sformatf("write past memory at %h", awaddr));
        write_queue[write_tail%64] <= {awid, awlen, awaddr};
        write_tail <= write_tail + 1;
      end
      if (wvalid && wready) begin
        memory[word_of(write_queue[write_head%64][47:0], write_beat)] <= wdata;
        if (wlast != (write_beat == write_queue[write_head%64][55:48])) error("WLAST misplaced");
        if (wlast) begin
          b_queue[b_tail%64] <= write_queue[write_head%64][59:56];
          b_tail <= b_tail + 1;
          write_head <= write_head + 1;
          write_beat <= 0;
        end else begin
          write_beat <= write_beat + 1;
        end
      end
      if (bvalid && bready) b_head <= b_head + 1;
    end
  end

  // Icarus gets $isunknown of a concatenation wrong, so the bench reduces the
  // bits itself. Values are at most 256 bits wide.
  function automatic bit unknown(input logic [255:0] value);
    return (^value) === 1'bx;
  endfunction

  // Control outputs must be known in every cycle once reset is released, and
  // request fields whenever their valid is high
  always @(posedge clk) begin
    if (checking) begin
      if (unknown({apb_pready, apb_pslverr, awvalid, wvalid, bready, arvalid, rready, irq})) begin
        error($sformatf(
              "unknown control output: pready %b pslverr %b awvalid %b wvalid %b bready %b arvalid %b rready %b irq %b",
              apb_pready,
              apb_pslverr,
              awvalid,
              wvalid,
              bready,
              arvalid,
              rready,
              irq
              ));
      end
      if (arvalid === 1'b1 && unknown({arid, araddr, arlen, arsize, arburst})) begin
        error($sformatf("unknown read request: id %h addr %h len %h", arid, araddr, arlen));
      end
      if (awvalid === 1'b1 && unknown({awid, awaddr, awlen, awsize, awburst})) begin
        error($sformatf("unknown write request: id %h addr %h len %h", awid, awaddr, awlen));
      end
      if (wvalid === 1'b1 && unknown({wdata, wstrb, wlast})) error("unknown write data");
    end
  end

  // APB
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data_in,
                            output logic [31:0] data_out);
    int wait_cycles = 0;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data_in;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    while (apb_pready !== 1'b1 && wait_cycles < 100) begin
      wait_cycles++;
      @(posedge clk);
    end
    if (apb_pready !== 1'b1) error($sformatf("APB access to %h never completes", addr));
    if (apb_pslverr !== 1'b0)
      error($sformatf("APB access to %h gets PSLVERR %b", addr, apb_pslverr));
    data_out = apb_prdata;
    if (!write && unknown(data_out)) error($sformatf("APB read of %h returns %h", addr, data_out));
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, 32'h0, data);
  endtask

  // Result ring against the expected records, which match slots in any order
  logic [255:0] expected[ExpectedSlots];
  bit used[ExpectedSlots];

  function automatic logic [255:0] ring_slot(input int slot);
    int word = word_of(RingBase, 2 * slot);
    return {memory[word+1], memory[word]};
  endfunction

  task automatic check_ring();
    int records = int'(expected[0][95:64]);
    logic [255:0] entry = ring_slot(0);
    if (entry !== expected[0]) begin
      error($sformatf("completion entry %h, expected %h", entry, expected[0]));
    end
    for (int slot = 1; slot <= records; slot++) begin
      logic [255:0] record = ring_slot(slot);
      bit found = 1'b0;
      for (int k = 1; k <= records && !found; k++) begin
        if (!used[k] && record === expected[k]) begin
          used[k] = 1'b1;
          found   = 1'b1;
        end
      end
      if (!found) error($sformatf("ring slot %0d holds an unexpected record %h", slot, record));
    end
    for (int k = 1; k <= records; k++) begin
      if (!used[k]) error($sformatf("expected record %h is missing", expected[k]));
    end
    $display("netlist_tb: %0d records checked", records);
  endtask

  string memory_file;
  string expected_file;
  logic [31:0] data;
  int unsigned start;

  initial begin
    if (!$value$plusargs(
            "memory=%s", memory_file
        ) || !$value$plusargs(
            "expected=%s", expected_file
        )) begin
      $display("netlist_tb: error: +memory=<file> and +expected=<file> are required");
      $finish;
    end
    for (int k = 0; k < MemoryWords; k++) memory[k] = '0;
    for (int k = 0; k < ExpectedSlots; k++) expected[k] = 'x;
    if ($test$plusargs("vcd")) begin
      $dumpfile("netlist_tb.vcd");
      $dumpvars(0, u_dut.u_db_stream);
    end
    $readmemh(memory_file, memory);
    $readmemh(expected_file, expected);
    #1 rst_n = 1'b0;

    // Reset, then checks from the cycle the internal reset is released
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    checking = 1'b1;

    reg_read(RegId, data);
    $display("netlist_tb: ID %h, %0d elements, build %0d", data, data[31:16], data[8]);

    reg_write(RegSpillLo, SpillBase[31:0]);
    reg_write(RegSpillHi, 32'(SpillBase[47:32]));
    reg_write(RegSpillSize, AreaBytes);
    reg_write(RegScrLo, ScratchBase[31:0]);
    reg_write(RegScrHi, 32'(ScratchBase[47:32]));
    reg_write(RegScrSize, AreaBytes);
    reg_write(RegSqBaseLo, SqBase[31:0]);
    reg_write(RegSqBaseHi, 32'(SqBase[47:32]));
    reg_write(RegSqSize, 32'd2);
    reg_write(RegIrqEnable, 32'h1);
    reg_write(RegCtrl, 32'h1);
    reg_write(RegSqTail, 32'd1);

    start = cycle;
    while (irq !== 1'b1 && cycle - start < TimeoutCycles) @(posedge clk);
    if (irq !== 1'b1) begin
      error($sformatf("no interrupt within %0d cycles", TimeoutCycles));
    end else begin
      $display("netlist_tb: job done after %0d cycles", cycle - start);
      reg_read(RegQDone, data);
      if (data !== 32'd1) error($sformatf("Q_DONE %h, expected 1", data));
      reg_read(RegSqHead, data);
      if (data !== 32'd1) error($sformatf("SQ_HEAD %h, expected 1", data));
      reg_read(RegErrInfo, data);
      if (data !== 32'd0) error($sformatf("ERR_INFO %h, expected 0", data));
      reg_read(RegIrqStatus, data);
      if (data !== 32'h1) error($sformatf("IRQ_STATUS %h, expected 1", data));
      reg_write(RegIrqStatus, data);
      repeat (2) @(posedge clk);
      if (irq !== 1'b0) error("interrupt stays high after IRQ_STATUS is cleared");
      check_ring();
    end

    if (errors == 0) $display("netlist_tb: PASS");
    else $display("netlist_tb: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
