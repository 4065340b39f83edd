// Query of the traced pair
`include "uv_assert.svh"

// Gives the query address and length of the pair being traced. An unpacked
// job takes them from its configuration. In a packed job the pair's entry of
// the query table is read as a single beat through the engine's read client,
// and its ADDR and LEN hold until the next entry is read. The beat lands
// straight in the entry registers, so the request needs no landing space, and
// the entry's address goes into the register that held the request's.
module uv_traceback_entry
  import uv_pkg::*;
#(
    parameter uv_build_e Build = BUILD_PROTEIN
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                 packed_i,
    input logic [    AddrW-1:0] table_addr_i,
    input logic [QueryLenW-1:0] job_query_len_i,

    input  logic                          start_i,
    input  uv_query_idx_t                 query_i,
    output logic                          done_o,
    output logic                          failed_o,
    output logic          [    AddrW-1:0] query_addr_o,
    output logic          [QueryLenW-1:0] query_len_o,

    output logic                    req_valid_o,
    input  logic                    req_ready_i,
    input  logic                    req_held_i,
    output uv_dma_req_t             req_o,
    input  logic                    land_valid_i,
    input  logic        [DataW-1:0] land_data_i,
    input  logic                    land_err_i,

    output logic idle_o
);

  localparam int unsigned Pes = build_pes(Build);
  localparam int unsigned EntryOffW = $clog2(QueryEntryBytes);

  logic                               req_q;
  logic                               wait_q;
  logic                               done_q;
  logic                               failed_q;
  logic            [AddrW-1:BeatOffW] addr_q;
  logic            [   QueryLenW-1:0] entry_len_q;
  uv_query_entry_t                    entry;

  // Request and landing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q    <= 1'b0;
      wait_q   <= 1'b0;
      done_q   <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (flush_i) begin
        req_q  <= req_valid_o && !req_ready_i;
        wait_q <= 1'b0;
      end else begin
        if (start_i) begin
          req_q  <= 1'b1;
          wait_q <= 1'b1;
        end else if (req_valid_o && req_ready_i) begin
          req_q <= 1'b0;
        end
        if (land_valid_i && wait_q) begin
          wait_q   <= 1'b0;
          done_q   <= 1'b1;
          failed_q <= land_err_i;
        end
      end
    end
  end

  if (EntryOffW != BeatOffW) begin : g_entry_check
    $error("uv_traceback_entry: a table entry must be one beat");
  end

  // A request on offer at the read client stays until taken, also through a
  // flush, and its beat then lands with nobody waiting for it
  assign req_valid_o = req_q && (!flush_i || req_held_i);
  assign req_o.addr = {addr_q, BeatOffW'(0)};
  assign req_o.len = '0;

  // Entry fields. The profile loader checked every entry before the pass, so
  // the address is aligned and the length fits.
  assign entry = uv_query_entry_t'(land_data_i);

  // The request address is needed only until the request is taken, which is
  // always before its beat lands
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      addr_q <= table_addr_i[AddrW-1:BeatOffW] + (AddrW - BeatOffW)'(query_i);
    end else if (land_valid_i && wait_q && !flush_i) begin
      addr_q <= entry.addr[AddrW-1:BeatOffW];
    end
    if (land_valid_i && wait_q && !flush_i) begin
      entry_len_q <= QueryLenW'(entry.len);
    end
  end

  assign query_addr_o = packed_i ? {addr_q, BeatOffW'(0)} : table_addr_i;
  assign query_len_o = packed_i ? entry_len_q : job_query_len_i;
  assign done_o = done_q;
  assign failed_o = failed_q;
  assign idle_o = !req_q && !wait_q;

  logic unused;
  assign unused = ^{table_addr_i[BeatOffW-1:0], entry.rsvd_106, entry.threshold, entry.rsvd_80,
                    entry.rsvd_48, entry.addr[BeatOffW-1:0], entry.len[QueryEntryLenW-1:QueryLenW]};

  `UV_ASSERT(StartPacked, start_i |-> packed_i && !req_q && !wait_q && !flush_i)
  `UV_ASSERT_HANDSHAKE_STOP(ReqHandshake, req_valid_o, req_ready_i, req_o, flush_i && !req_held_i)
  `UV_ASSERT(OfferKept, flush_i && req_held_i && req_q |-> req_valid_o)
  `UV_ASSERT(LandExpected, land_valid_i |-> (wait_q && !req_q) || flush_i)
  `UV_ASSERT(DoneAfterStart, done_o |-> packed_i)
  `UV_ASSERT(EntryAligned,
             land_valid_i && wait_q && !flush_i && !land_err_i |-> entry.addr[BeatOffW-1:0] == '0)
  `UV_ASSERT(
      EntryLenFits,
      land_valid_i && wait_q && !flush_i && !land_err_i |-> entry.len != '0 && entry.len <= QueryEntryLenW'(Pes))

endmodule
