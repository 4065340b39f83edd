// Memory behind the AXI port, reset with the block

uv_axi_mem #(
  .IdW      (AxiIdW),
  .AddrW    (AddrW),
  .DataW    (DataW),
  .MaxReads (MaxReadsOutstanding),
  .MaxWrites(MaxWritesOutstanding)
) u_mem (
  .clk_i        (clk),
  .rst_ni       (rst_n),
  .axi_awid_i   (awid),
  .axi_awaddr_i (awaddr),
  .axi_awlen_i  (awlen),
  .axi_awsize_i (awsize),
  .axi_awburst_i(awburst),
  .axi_awlock_i (awlock),
  .axi_awcache_i(awcache),
  .axi_awprot_i (awprot),
  .axi_awqos_i  (awqos),
  .axi_awvalid_i(awvalid),
  .axi_awready_o(awready),
  .axi_wdata_i  (wdata),
  .axi_wstrb_i  (wstrb),
  .axi_wlast_i  (wlast),
  .axi_wvalid_i (wvalid),
  .axi_wready_o (wready),
  .axi_bid_o    (bid),
  .axi_bresp_o  (bresp),
  .axi_bvalid_o (bvalid),
  .axi_bready_i (bready),
  .axi_arid_i   (arid),
  .axi_araddr_i (araddr),
  .axi_arlen_i  (arlen),
  .axi_arsize_i (arsize),
  .axi_arburst_i(arburst),
  .axi_arlock_i (arlock),
  .axi_arcache_i(arcache),
  .axi_arprot_i (arprot),
  .axi_arqos_i  (arqos),
  .axi_arvalid_i(arvalid),
  .axi_arready_o(arready),
  .axi_rid_o    (rid),
  .axi_rdata_o  (rdata),
  .axi_rresp_o  (rresp),
  .axi_rlast_o  (rlast),
  .axi_rvalid_o (rvalid),
  .axi_rready_i (rready)
);

task automatic mem_write(longint unsigned addr, byte unsigned data[]);
  foreach (data[k]) u_mem.write_byte(AddrW'(addr + k), data[k]);
endtask

function automatic byte unsigned mem_read_byte(longint unsigned addr);
  return u_mem.read_byte(AddrW'(addr));
endfunction

// SLVERR, or DECERR when decerr is set, on every access to [lo, hi)
function automatic void mem_fault(bit write, longint unsigned lo, longint unsigned hi, bit decerr);
  u_mem.add_error_range(write, AddrW'(lo), AddrW'(hi), decerr ? 2'b11 : 2'b10);
endfunction

function automatic void mem_fault_clear();
  u_mem.clear_errors();
endfunction

// Random latency up to the given maxima; backpressure on every channel when stall is set
function automatic void mem_configure(int unsigned read_max, int unsigned write_max, bit stall);
  u_mem.set_read_latency(1, read_max);
  u_mem.set_write_latency(1, write_max);
  if (stall) u_mem.set_stalls(20, 20, 20, 10, 10);
  else u_mem.set_stalls(0, 0, 0, 0, 0);
  u_mem.set_ordering(1'b1, 1'b1);
endfunction
