// RAM-backed FIFO with valid/ready on both sides
`include "uv_assert.svh"

// Same ports and fill count as uv_fifo, with the entries held in a uv_ram_1r1w.
// The read register of the RAM serves as the output stage: a read is issued
// whenever the output is empty or being taken, so one entry leaves per cycle.
// An entry becomes visible two cycles after it is pushed, because the RAM
// returns old data for an address written in the same cycle.
module uv_fifo_ram #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 32,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] stored_q;
  logic out_valid_q;
  logic push;
  logic pop;
  logic read;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = out_valid_q;
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;
  assign read = (stored_q != '0) && (!out_valid_q || out_ready_i);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers, entries in the RAM and the total fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      count_q     <= '0;
      stored_q    <= '0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      count_q     <= '0;
      stored_q    <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      stored_q <= stored_q + CountW'(push) - CountW'(read);
      count_q  <= count_q + CountW'(push) - CountW'(pop);
      if (read) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  uv_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(out_data_o)
  );

  `UV_ASSERT(NoOverflow, in_valid_i && !in_ready_o |-> !push)
  `UV_ASSERT(CountInRange, count_q <= CountW'(Depth))
  `UV_ASSERT(CountSplit, count_q == stored_q + CountW'(out_valid_q))
  // A flush may withdraw the head entry
  `UV_ASSERT_HANDSHAKE_STOP(OutHandshake, out_valid_o, out_ready_i, out_data_o, flush_i)
  `UV_ASSERT_KNOWN(CountKnown, count_q)

endmodule
