// DMA, the block's only AXI4 manager. Every read client has one fixed ARID and
// every write client one fixed AWID, equal to its client number, so data of
// one client comes back in order. Reads reserve landing room and writes stage
// their whole burst before the address goes out, so neither R nor W ever waits
// on a client.
// A stream client can have a burst handed over highest address first, while
// the burst on AXI stays ascending.
`include "uv_assert.svh"

module uv_dma
  import uv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read clients
    input  logic          [NumRdClients-1:0] rd_req_valid_i,
    output logic          [NumRdClients-1:0] rd_req_ready_o,
    input  uv_dma_req_t   [NumRdClients-1:0] rd_req_i,
    input  logic          [NumRdClients-1:0] rd_req_down_i,
    output logic          [NumRdClients-1:0] rd_data_valid_o,
    input  logic          [NumRdClients-1:0] rd_data_ready_i,
    output uv_dma_rdata_t [NumRdClients-1:0] rd_data_o,

    // Write clients
    input  logic          [NumWrClients-1:0] wr_req_valid_i,
    output logic          [NumWrClients-1:0] wr_req_ready_o,
    input  uv_dma_req_t   [NumWrClients-1:0] wr_req_i,
    input  logic          [NumWrClients-1:0] wr_data_valid_i,
    output logic          [NumWrClients-1:0] wr_data_ready_o,
    input  uv_dma_wdata_t [NumWrClients-1:0] wr_data_i,
    output logic          [NumWrClients-1:0] wr_resp_valid_o,
    input  logic          [NumWrClients-1:0] wr_resp_ready_i,
    output uv_dma_wresp_t [NumWrClients-1:0] wr_resp_o,

    output logic idle_o,

    // AXI4 write address
    output logic [ AxiIdW-1:0] axi_awid_o,
    output logic [  AddrW-1:0] axi_awaddr_o,
    output logic [AxiLenW-1:0] axi_awlen_o,
    output logic [        2:0] axi_awsize_o,
    output logic [        1:0] axi_awburst_o,
    output logic               axi_awlock_o,
    output logic [        3:0] axi_awcache_o,
    output logic [        2:0] axi_awprot_o,
    output logic [        3:0] axi_awqos_o,
    output logic               axi_awvalid_o,
    input  logic               axi_awready_i,

    // AXI4 write data
    output logic [DataW-1:0] axi_wdata_o,
    output logic [StrbW-1:0] axi_wstrb_o,
    output logic             axi_wlast_o,
    output logic             axi_wvalid_o,
    input  logic             axi_wready_i,

    // AXI4 write response
    input  logic [AxiIdW-1:0] axi_bid_i,
    input  logic [       1:0] axi_bresp_i,
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,

    // AXI4 read address
    output logic [ AxiIdW-1:0] axi_arid_o,
    output logic [  AddrW-1:0] axi_araddr_o,
    output logic [AxiLenW-1:0] axi_arlen_o,
    output logic [        2:0] axi_arsize_o,
    output logic [        1:0] axi_arburst_o,
    output logic               axi_arlock_o,
    output logic [        3:0] axi_arcache_o,
    output logic [        2:0] axi_arprot_o,
    output logic [        3:0] axi_arqos_o,
    output logic               axi_arvalid_o,
    input  logic               axi_arready_i,

    // AXI4 read data
    input  logic [AxiIdW-1:0] axi_rid_i,
    input  logic [ DataW-1:0] axi_rdata_i,
    input  logic [       1:0] axi_rresp_i,
    input  logic              axi_rlast_i,
    input  logic              axi_rvalid_i,
    output logic              axi_rready_o
);

  logic rd_idle;
  logic wr_idle;

  uv_dma_rd u_rd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_req_down_i  (rd_req_down_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data_o),
      .axi_arid_o     (axi_arid_o),
      .axi_araddr_o   (axi_araddr_o),
      .axi_arlen_o    (axi_arlen_o),
      .axi_arsize_o   (axi_arsize_o),
      .axi_arburst_o  (axi_arburst_o),
      .axi_arlock_o   (axi_arlock_o),
      .axi_arcache_o  (axi_arcache_o),
      .axi_arprot_o   (axi_arprot_o),
      .axi_arqos_o    (axi_arqos_o),
      .axi_arvalid_o  (axi_arvalid_o),
      .axi_arready_i  (axi_arready_i),
      .axi_rid_i      (axi_rid_i),
      .axi_rdata_i    (axi_rdata_i),
      .axi_rresp_i    (axi_rresp_i),
      .axi_rlast_i    (axi_rlast_i),
      .axi_rvalid_i   (axi_rvalid_i),
      .axi_rready_o   (axi_rready_o),
      .idle_o         (rd_idle)
  );

  uv_dma_wr u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_resp_valid_o(wr_resp_valid_o),
      .wr_resp_ready_i(wr_resp_ready_i),
      .wr_resp_o      (wr_resp_o),
      .axi_awid_o     (axi_awid_o),
      .axi_awaddr_o   (axi_awaddr_o),
      .axi_awlen_o    (axi_awlen_o),
      .axi_awsize_o   (axi_awsize_o),
      .axi_awburst_o  (axi_awburst_o),
      .axi_awlock_o   (axi_awlock_o),
      .axi_awcache_o  (axi_awcache_o),
      .axi_awprot_o   (axi_awprot_o),
      .axi_awqos_o    (axi_awqos_o),
      .axi_awvalid_o  (axi_awvalid_o),
      .axi_awready_i  (axi_awready_i),
      .axi_wdata_o    (axi_wdata_o),
      .axi_wstrb_o    (axi_wstrb_o),
      .axi_wlast_o    (axi_wlast_o),
      .axi_wvalid_o   (axi_wvalid_o),
      .axi_wready_i   (axi_wready_i),
      .axi_bid_i      (axi_bid_i),
      .axi_bresp_i    (axi_bresp_i),
      .axi_bvalid_i   (axi_bvalid_i),
      .axi_bready_o   (axi_bready_o),
      .idle_o         (wr_idle)
  );

  assign idle_o = rd_idle && wr_idle;

  `UV_ASSERT_KNOWN(IdleKnown, idle_o)

endmodule
