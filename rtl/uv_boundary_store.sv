// Side store of the boundary manager: one FIFO of sequence entries per stream.
// Both FIFOs share one RAM, stream in the top address bit, and each keeps its
// oldest entry in a head register. A pop reads the next entry at once, so the
// new head is there two cycles later, which is the shortest time between two
// output slots of one stream. A stream whose store ran empty refills its head
// through the read port when the other stream is not popping.
`include "uv_assert.svh"

module uv_boundary_store #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 32,
    localparam int unsigned PtrW   = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        flush_i,
    input  logic                        push_i,
    input  logic                        push_stream_i,
    input  logic [Width-1:0]            push_data_i,
    input  logic [      1:0]            pop_i,
    output logic [      1:0]            head_valid_o,
    output logic [      1:0][Width-1:0] head_o,
    output logic [      1:0]            full_o,
    output logic [      1:0]            empty_o
);

  logic [      1:0][  PtrW-1:0] wr_ptr_q;
  logic [      1:0][  PtrW-1:0] rd_ptr_q;
  logic [      1:0][CountW-1:0] count_q;
  logic [      1:0]             head_valid_q;
  logic [      1:0][ Width-1:0] head_q;
  logic [      1:0]             loading_q;

  logic [      1:0]             pop_read;
  logic [      1:0]             fill_read;
  logic                         rd_en;
  logic                         rd_stream;
  logic [ PtrW-1:0]             rd_ptr;
  logic [Width-1:0]             rd_data;

  // Read requests
  for (genvar s = 0; s < 2; s++) begin : gen_request
    assign pop_read[s]  = pop_i[s] && (count_q[s] > CountW'(1));
    assign fill_read[s] = !head_valid_q[s] && !loading_q[s] && (count_q[s] != '0);
  end

  // A pop read always wins the port. Only one stream pops in a cycle, and a
  // stream that needs a fill has no head to pop, so a fill waits two cycles at most.
  always_comb begin
    rd_en = 1'b1;
    rd_stream = 1'b0;
    rd_ptr = rd_ptr_q[0];
    if (pop_read[0]) begin
      rd_ptr = rd_ptr_q[0] + 1'b1;
    end else if (pop_read[1]) begin
      rd_stream = 1'b1;
      rd_ptr = rd_ptr_q[1] + 1'b1;
    end else if (fill_read[0]) begin
      rd_ptr = rd_ptr_q[0];
    end else if (fill_read[1]) begin
      rd_stream = 1'b1;
      rd_ptr = rd_ptr_q[1];
    end else begin
      rd_en = 1'b0;
    end
  end

  uv_ram_1r1w #(
      .Width(Width),
      .Depth(2 * Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_i && !flush_i),
      .wr_addr_i({push_stream_i, wr_ptr_q[push_stream_i]}),
      .wr_data_i(push_data_i),
      .rd_en_i  (rd_en),
      .rd_addr_i({rd_stream, rd_ptr}),
      .rd_data_o(rd_data)
  );

  // Pointers, fill levels and head state
  for (genvar s = 0; s < 2; s++) begin : gen_stream
    logic push;
    logic read;

    assign push = push_i && (push_stream_i == 1'(s));
    assign read = rd_en && (rd_stream == 1'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[s]     <= '0;
        rd_ptr_q[s]     <= '0;
        count_q[s]      <= '0;
        head_valid_q[s] <= 1'b0;
        loading_q[s]    <= 1'b0;
      end else if (flush_i) begin
        wr_ptr_q[s]     <= '0;
        rd_ptr_q[s]     <= '0;
        count_q[s]      <= '0;
        head_valid_q[s] <= 1'b0;
        loading_q[s]    <= 1'b0;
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
        loading_q[s] <= read;
        if (loading_q[s]) begin
          head_valid_q[s] <= 1'b1;
        end else if (pop_i[s]) begin
          head_valid_q[s] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (loading_q[s]) begin
        head_q[s] <= rd_data;
      end
    end

    assign full_o[s]  = (count_q[s] == CountW'(Depth));
    assign empty_o[s] = (count_q[s] == '0);

    `UV_ASSERT(NoOverflow, push |-> count_q[s] != CountW'(Depth) || pop_i[s])
    `UV_ASSERT(PopNeedsHead, pop_i[s] |-> head_valid_q[s] && !flush_i)
    `UV_ASSERT(LoadOnlyWhenEmptyHead, loading_q[s] |-> !head_valid_q[s])
    `UV_ASSERT(CountInRange, count_q[s] <= CountW'(Depth))
    `UV_ASSERT(HeadMeansEntry, head_valid_q[s] |-> count_q[s] != '0)
  end

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  `UV_ASSERT(OnePopPerCycle, $onehot0(pop_i))
  `UV_ASSERT_KNOWN(PushKnown, push_i)
  `UV_ASSERT_KNOWN(PopKnown, pop_i)

endmodule
