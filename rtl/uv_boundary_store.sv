// Side store of the boundary manager: one FIFO of sequence entries per stream.
// Both FIFOs share one RAM, stream in the top address bit. Each advance reads
// the oldest entry of the stream whose slot is captured, so the RAM's read
// register holds that stream's head in the cycle the output side looks at the
// slot. Slots of one stream reach the output side two cycles apart at least,
// so a pop has moved the pointer before the stream's next read.
`include "uv_assert.svh"

module uv_boundary_store #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 32,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic             push_stream_i,
    input  logic [Width-1:0] push_data_i,
    input  logic             read_i,
    input  logic             read_stream_i,
    input  logic [      1:0] pop_i,
    output logic [Width-1:0] head_o,
    output logic [      1:0] full_o,
    output logic [      1:0] empty_o
);

  logic [1:0][  PtrW-1:0] wr_ptr_q;
  logic [1:0][  PtrW-1:0] rd_ptr_q;
  logic [1:0][CountW-1:0] count_q;

  uv_ram_1r1w #(
      .Width(Width),
      .Depth(2 * Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_i && !flush_i),
      .wr_addr_i({push_stream_i, wr_ptr_q[push_stream_i]}),
      .wr_data_i(push_data_i),
      .rd_en_i  (read_i),
      .rd_addr_i({read_stream_i, rd_ptr_q[read_stream_i]}),
      .rd_data_o(head_o)
  );

  // Pointers and fill levels
  for (genvar s = 0; s < 2; s++) begin : gen_stream
    logic push;

    assign push = push_i && (push_stream_i == 1'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[s] <= '0;
        rd_ptr_q[s] <= '0;
        count_q[s]  <= '0;
      end else if (flush_i) begin
        wr_ptr_q[s] <= '0;
        rd_ptr_q[s] <= '0;
        count_q[s]  <= '0;
      end else begin
        if (push) begin
          wr_ptr_q[s] <= wr_ptr_q[s] + 1'b1;
        end
        if (pop_i[s]) begin
          rd_ptr_q[s] <= rd_ptr_q[s] + 1'b1;
        end
        if (push && !pop_i[s]) begin
          count_q[s] <= count_q[s] + 1'b1;
        end else if (pop_i[s] && !push) begin
          count_q[s] <= count_q[s] - 1'b1;
        end
      end
    end

    assign full_o[s]  = (count_q[s] == CountW'(Depth));
    assign empty_o[s] = (count_q[s] == '0);

    `UV_ASSERT(NoOverflow, push |-> count_q[s] != CountW'(Depth) || pop_i[s])
    `UV_ASSERT(PopNeedsEntry, pop_i[s] |-> count_q[s] != '0 && !flush_i)
    `UV_ASSERT(CountInRange, count_q[s] <= CountW'(Depth))
  end

  // A pop takes the entry read in the cycle before
  for (genvar s = 0; s < 2; s++) begin : gen_check
    `UV_ASSERT(PopAfterRead, pop_i[s] |-> $past(read_i && read_stream_i == 1'(s)))
  end

  `UV_ASSERT(NoReadAtPop, read_i |-> !pop_i[read_stream_i])
  `UV_ASSERT(OnePopPerCycle, $onehot0(pop_i))
  `UV_ASSERT_KNOWN(PushKnown, push_i)
  `UV_ASSERT_KNOWN(PopKnown, pop_i)
  `UV_ASSERT_KNOWN(ReadKnown, read_i)

endmodule
