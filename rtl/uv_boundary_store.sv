// Side store of the boundary manager: one FIFO of sequence entries per stream.
// Both FIFOs share one RAM, stream in the top address bit. In an unpacked pass
// each advance reads the oldest entry of the stream whose slot is captured, so
// the RAM's read register holds that stream's head in the cycle the output side
// looks at the slot. In a packed pass the collector reads entries by position
// instead, and the head of a stream retires when the last query of the job
// reports it.
`include "uv_assert.svh"

module uv_boundary_store #(
    parameter  int unsigned Width   = 8,
    parameter  int unsigned Depth   = 32,
    parameter  bit          Counted = 1'b0,
    parameter  int unsigned Queries = 8,
    parameter  int unsigned OwedW   = 4,
    localparam int unsigned PtrW    = $clog2(Depth),
    localparam int unsigned CountW  = $clog2(Depth + 1),
    localparam int unsigned QueryW  = (Queries > 1) ? $clog2(Queries) : 1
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
    output logic [      1:0] empty_o,
    output logic [      1:0] pop_o,

    // Packed pass: read by position and retire on the last owed result
    input logic              count_on_i,
    input logic [ OwedW-1:0] owed_i,
    input logic              collect_i,
    input logic              collect_stream_i,
    input logic [  PtrW-1:0] collect_pos_i,
    input logic [QueryW-1:0] collect_query_i
);

  logic [   1:0][  PtrW-1:0] wr_ptr_q;
  logic [   1:0][    PtrW:0] rd_ptr_q;
  logic [   1:0][CountW-1:0] count_q;

  logic                      rd_en;
  logic [PtrW:0]             rd_addr;
  logic [   1:0]             retire;
  logic [   1:0]             pop;

  if (Depth != (1 << PtrW)) begin : g_depth_check
    $error("uv_boundary_store: Depth must be a power of two");
  end

  assign rd_en = count_on_i ? collect_i : read_i;
  assign rd_addr = count_on_i ? {collect_stream_i, collect_pos_i} :
      {read_stream_i, rd_ptr_q[read_stream_i][PtrW-1:0]};

  uv_ram_1r1w #(
      .Width(Width),
      .Depth(2 * Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_i && !flush_i),
      .wr_addr_i({push_stream_i, wr_ptr_q[push_stream_i]}),
      .wr_data_i(push_data_i),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(head_o)
  );

  // Every query reports the sequences of a stream in order, so per stream and
  // query we keep the position it reports next. It carries one bit more than
  // the pointers, because a query can be a whole store ahead of the head. The
  // head has been reported by a query once that position is past the read
  // pointer, and it retires when the collected result is the last one missing.
  // A collect is counted in the cycle after its read, which keeps the path
  // from the taps through the collector's pick off the pointers.
  if (Counted) begin : g_owed
    logic                                    report_q;
    logic                                    report_stream_q;
    logic [   PtrW-1:0]                      report_pos_q;
    logic [ QueryW-1:0]                      report_query_q;
    logic [        1:0][Queries-1:0][PtrW:0] next_q;
    logic [Queries-1:0]                      reported;
    logic [     PtrW:0]                      report_next;
    logic [     PtrW:0]                      head;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        report_q <= 1'b0;
      end else begin
        report_q <= count_on_i && collect_i && !flush_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (collect_i) begin
        report_stream_q <= collect_stream_i;
        report_pos_q    <= collect_pos_i;
        report_query_q  <= collect_query_i;
      end
    end

    assign head = rd_ptr_q[report_stream_q];
    assign report_next = {next_q[report_stream_q][report_query_q][PtrW], report_pos_q} + 1'b1;

    for (genvar q = 0; q < Queries; q++) begin : gen_reported
      assign reported[q] = (OwedW'(q) >= owed_i) || (report_query_q == QueryW'(q)) ||
          (next_q[report_stream_q][q] != head);
    end

    for (genvar s = 0; s < 2; s++) begin : gen_owed_stream
      assign retire[s] = count_on_i && report_q && !flush_i && (report_stream_q == 1'(s)) &&
          (&reported);

      for (genvar q = 0; q < Queries; q++) begin : gen_query
        logic take;

        assign take = report_q && (report_stream_q == 1'(s)) && (report_query_q == QueryW'(q));

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            next_q[s][q] <= '0;
          end else if (flush_i) begin
            next_q[s][q] <= '0;
          end else if (take) begin
            next_q[s][q] <= report_next;
          end
        end
      end

      // Entries of a stream retire in order, because every tap reports the
      // sequences of a stream in order and each entry waits for all of them
      `UV_ASSERT(RetireHead, retire[s] |-> report_pos_q == rd_ptr_q[s][PtrW-1:0])
    end

    `UV_ASSERT(OwedInRange, push_i && count_on_i |-> owed_i != '0)
    `UV_ASSERT(OwedQueries, report_q && count_on_i |-> 32'(owed_i) <= Queries)
    `UV_ASSERT(CollectOwed, report_q && count_on_i |-> OwedW'(report_query_q) < owed_i)
    `UV_ASSERT(CollectInOrder,
               report_q && count_on_i |->
               report_pos_q == next_q[report_stream_q][report_query_q][PtrW-1:0])
    `UV_ASSERT(CollectStored,
               collect_i && count_on_i |->
               CountW'(PtrW'(collect_pos_i - rd_ptr_q[collect_stream_i][PtrW-1:0])) <
               count_q[collect_stream_i])
  end else begin : g_no_owed
    logic unused;
    assign unused = ^{owed_i, collect_stream_i, collect_pos_i, collect_query_i};
    assign retire = '0;
  end

  assign pop   = count_on_i ? retire : pop_i;
  assign pop_o = pop;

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
        if (pop[s]) begin
          rd_ptr_q[s] <= rd_ptr_q[s] + 1'b1;
        end
        if (push && !pop[s]) begin
          count_q[s] <= count_q[s] + 1'b1;
        end else if (pop[s] && !push) begin
          count_q[s] <= count_q[s] - 1'b1;
        end
      end
    end

    assign full_o[s]  = (count_q[s] == CountW'(Depth));
    assign empty_o[s] = (count_q[s] == '0);

    `UV_ASSERT(NoOverflow, push |-> count_q[s] != CountW'(Depth) || pop[s])
    `UV_ASSERT(PopNeedsEntry, pop[s] |-> count_q[s] != '0 && !flush_i)
    `UV_ASSERT(CountInRange, count_q[s] <= CountW'(Depth))
  end

  // A pop of an unpacked pass takes the entry read in the cycle before
  for (genvar s = 0; s < 2; s++) begin : gen_check
    `UV_ASSERT(PopAfterRead, pop_i[s] |-> $past(read_i && read_stream_i == 1'(s)))
  end

  `UV_ASSERT(NoReadAtPop, read_i && !count_on_i |-> !pop_i[read_stream_i])
  `UV_ASSERT(OnePopPerCycle, $onehot0(pop_i))
  `UV_ASSERT(NoTrackerPopWhenCounted, count_on_i |-> pop_i == '0)
  `UV_ASSERT(NoCollectUnlessCounted, collect_i |-> count_on_i)
  `UV_ASSERT_KNOWN(PushKnown, push_i)
  `UV_ASSERT_KNOWN(PopKnown, pop_i)
  `UV_ASSERT_KNOWN(ReadKnown, read_i)
  `UV_ASSERT_KNOWN(CollectKnown, collect_i)

endmodule
