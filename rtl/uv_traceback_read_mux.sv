// Traceback read client
`include "uv_assert.svh"

// Shares the traceback read client among the engine's read streams. The
// streams reserve landing space before their requests go out, so beats are
// always taken, and the order of issue, kept in a tag FIFO, tells whose burst
// each beat belongs to. A request that waits keeps its grant, so its payload
// holds until it is taken.
module uv_traceback_read_mux
  import uv_pkg::*;
#(
    parameter  int unsigned Streams = 4,
    localparam int unsigned StreamW = $clog2(Streams),
    localparam int unsigned CountW  = $clog2(MaxReadsOutstanding + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [Streams-1:0] stream_req_valid_i,
    output logic        [Streams-1:0] stream_req_ready_o,
    output logic        [Streams-1:0] stream_req_held_o,
    input  uv_dma_req_t [Streams-1:0] stream_req_i,
    output logic        [Streams-1:0] stream_land_o,
    output logic        [ CountW-1:0] outstanding_o,

    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output uv_dma_req_t rd_req_o,
    input  logic        rd_data_valid_i,
    output logic        rd_data_ready_o,
    input  logic        rd_data_last_i
);

  logic [Streams-1:0] grant;
  logic [StreamW-1:0] grant_idx;
  logic               grant_valid;
  logic               tag_ready;
  logic               tag_valid;
  logic [StreamW-1:0] tag;
  logic               rd_take;
  logic               lock_q;
  logic [StreamW-1:0] lock_idx_q;
  logic [StreamW-1:0] pick;

  uv_arbiter #(
      .N(Streams)
  ) u_read_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (stream_req_valid_i),
      .take_i     (rd_take && (pick == grant_idx)),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_idx),
      .gnt_valid_o(grant_valid)
  );

  assign pick = (lock_q && stream_req_valid_i[lock_idx_q]) ? lock_idx_q : grant_idx;
  assign rd_req_valid_o = grant_valid && tag_ready;
  assign rd_req_o = stream_req_i[pick];
  assign rd_take = rd_req_valid_o && rd_req_ready_i;
  assign stream_req_ready_o = rd_take ? (Streams'(1) << pick) : '0;
  assign stream_req_held_o = lock_q ? (Streams'(1) << lock_idx_q) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      lock_idx_q <= '0;
    end else begin
      lock_q     <= rd_req_valid_o && !rd_req_ready_i;
      lock_idx_q <= pick;
    end
  end

  uv_fifo #(
      .Width(StreamW),
      .Depth(MaxReadsOutstanding)
  ) u_tags (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_take),
      .in_ready_o (tag_ready),
      .in_data_i  (pick),
      .out_valid_o(tag_valid),
      .out_ready_i(rd_data_valid_i && rd_data_last_i),
      .out_data_o (tag),
      .count_o    (outstanding_o)
  );

  // Landing space is reserved before a request goes out
  assign rd_data_ready_o = 1'b1;
  assign stream_land_o   = rd_data_valid_i ? (Streams'(1) << tag) : '0;

  logic unused;
  assign unused = ^{grant};

  `UV_ASSERT(BeatExpected, rd_data_valid_i |-> tag_valid)
  `UV_ASSERT(OneGrant, $onehot0(stream_req_ready_o))
  `UV_ASSERT_HANDSHAKE(ReadHandshake, rd_req_valid_o, rd_req_ready_i, rd_req_o)

endmodule
