// Ripple subtract on the library adder cells
//
// The adder cells invert both outputs, so the operands come in with alternate
// bits inverted and no inverter sits between two bits. The minuend has its
// even bits inverted, the subtrahend and the difference their odd bits, and
// the borrow is plain. Above the subtrahend only a borrow ripples, which takes
// a half adder on even bits and two gates on odd ones.
module uv_ripple_subtract #(
    parameter int unsigned Width = 10,
    parameter int unsigned SubtrahendW = 6
) (
    input  logic [      Width-1:0] minuend_i,
    input  logic [SubtrahendW-1:0] subtrahend_i,
    output logic [      Width-1:0] difference_o,
    output logic                   borrow_o
);

  if (Width % 2 != 0 || SubtrahendW > Width || SubtrahendW < 2) begin : g_width_check
    $error("uv_ripple_subtract: Width must be even and at least SubtrahendW, which is 2 or more");
  end

  // Carry into each bit, inverted on odd bits
  logic [Width:1] carry;

  for (genvar k = 0; k < Width; k++) begin : g_bit
    if (k == 0) begin : g_first
      uv_half_adder u_cell (
          .a_i     (minuend_i[0]),
          .b_i     (subtrahend_i[0]),
          .carry_no(carry[1]),
          .sum_no  (difference_o[0])
      );
    end else if (k < SubtrahendW) begin : g_full
      uv_full_adder u_cell (
          .a_i     (minuend_i[k]),
          .b_i     (subtrahend_i[k]),
          .carry_i (carry[k]),
          .carry_no(carry[k+1]),
          .sum_no  (difference_o[k])
      );
    end else if (k % 2 == 0) begin : g_half
      uv_half_adder u_cell (
          .a_i     (minuend_i[k]),
          .b_i     (carry[k]),
          .carry_no(carry[k+1]),
          .sum_no  (difference_o[k])
      );
    end else begin : g_gates
      assign carry[k+1] = !(minuend_i[k] || carry[k]);
      assign difference_o[k] = minuend_i[k] ^ carry[k];
    end
  end

  assign borrow_o = carry[Width];

endmodule
