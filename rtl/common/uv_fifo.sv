// Flop-based FIFO with valid/ready on both sides.
// Small FIFOs only: anything from about 1 kbit up goes through a RAM wrapper
// instead. Data registers carry no reset. With GatedLoads each entry loads
// through a clock gate of its own instead of an enable per flop, which pays
// off for wide entries.
`include "uv_assert.svh"

module uv_fifo #(
    parameter  int unsigned Width      = 8,
    parameter  int unsigned Depth      = 4,
    parameter  bit          GatedLoads = 1'b0,
    localparam int unsigned CountW     = $clog2(Depth + 1)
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

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  if (GatedLoads) begin : gen_gated
    for (genvar k = 0; k < Depth; k++) begin : gen_entry
      logic             load;
      logic             entry_clk;
      logic [Width-1:0] entry_q;

      assign load = push && (wr_ptr_q == PtrW'(k));

      uv_clock_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (load),
          .test_en_i(1'b0),
          .clk_o    (entry_clk)
      );

      always_ff @(posedge entry_clk) begin
        entry_q <= in_data_i;
      end

      assign mem_q[k] = entry_q;
    end
  end else begin : gen_enabled
    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data_i;
      end
    end
  end

  `UV_ASSERT(NoOverflow, in_valid_i && !in_ready_o |-> !push)
  `UV_ASSERT(CountInRange, count_q <= CountW'(Depth))
  // A flush may withdraw the head entry
  `UV_ASSERT_HANDSHAKE_STOP(OutHandshake, out_valid_o, out_ready_i, out_data_o, flush_i)
  `UV_ASSERT_KNOWN(CountKnown, count_q)

endmodule
