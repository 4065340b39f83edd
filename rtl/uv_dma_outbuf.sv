// Output buffer behind a RAM read port. The oldest entry sits in a register
// that drives the output, and the others wait in a small FIFO. The caller keeps
// a credit count, so a read is issued only when its data will find room. A
// buffer of Depth entries then sustains Depth entries per trip of the credit
// around the loop, which takes four cycles.
`include "uv_assert.svh"

module uv_dma_outbuf #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o,
    output logic             empty_o
);

  logic             head_valid_q;
  logic [Width-1:0] head_q;
  logic             head_free;
  logic             head_load;
  logic [Width-1:0] head_d;
  logic             tail_valid;

  assign head_free = !head_valid_q || out_ready_i;

  if (Depth > 1) begin : gen_tail
    logic                     tail_push;
    logic                     tail_ready;
    logic [        Width-1:0] tail_data;
    logic [$clog2(Depth)-1:0] tail_count;

    // New data bypasses the tail only when the tail is empty
    assign tail_push = in_valid_i && !(head_free && !tail_valid);
    assign head_load = head_free && (tail_valid || in_valid_i);
    assign head_d = tail_valid ? tail_data : in_data_i;

    uv_fifo #(
        .Width     (Width),
        .Depth     (Depth - 1),
        .GatedLoads(1'b1)
    ) u_tail (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (tail_push),
        .in_ready_o (tail_ready),
        .in_data_i  (in_data_i),
        .out_valid_o(tail_valid),
        .out_ready_i(head_free),
        .out_data_o (tail_data),
        .count_o    (tail_count)
    );

    `UV_ASSERT(TailNoOverflow, tail_push |-> tail_ready)
    `UV_ASSERT(TailBehindHead, (tail_count != '0) |-> head_valid_q)
  end else begin : gen_no_tail
    assign tail_valid = 1'b0;
    assign head_load = head_free && in_valid_i;
    assign head_d = in_data_i;

    `UV_ASSERT(HeadNoOverflow, in_valid_i |-> head_free)
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= head_load;
    end
  end

  // The data register loads through a clock gate rather than an enable per bit
  logic head_clk;

  uv_clock_gate u_head_gate (
      .clk_i    (clk_i),
      .en_i     (head_load),
      .test_en_i(1'b0),
      .clk_o    (head_clk)
  );

  always_ff @(posedge head_clk) begin
    head_q <= head_d;
  end

  assign out_valid_o = head_valid_q;
  assign out_data_o = head_q;
  assign empty_o = !head_valid_q && !tail_valid;

  `UV_ASSERT_HANDSHAKE(OutHandshake, out_valid_o, out_ready_i, out_data_o)
  `UV_ASSERT_KNOWN(InValidKnown, in_valid_i)

endmodule
