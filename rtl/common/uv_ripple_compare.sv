// Ripple magnitude compare on the library majority cells
//
// The majority cell inverts its output, so a has its odd bits inverted and b
// its even bits, and the carry needs no inverter between bits. With OrEqual
// set the result is a >= b, otherwise a > b.
module uv_ripple_compare #(
    parameter int unsigned Width = 10,
    parameter bit OrEqual = 1'b0
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic             greater_o
);

  if (Width % 2 != 0 || Width < 2) begin : g_width_check
    $error("uv_ripple_compare: Width must be even");
  end

  // Carry into each bit, inverted on odd bits
  logic [Width:1] carry;

  if (OrEqual) begin : g_or_equal
    assign carry[1] = !(a_i[0] || b_i[0]);
  end else begin : g_strict
    assign carry[1] = !(a_i[0] && b_i[0]);
  end

  for (genvar k = 1; k < Width; k++) begin : g_bit
    uv_majority u_cell (
        .a_i        (a_i[k]),
        .b_i        (b_i[k]),
        .c_i        (carry[k]),
        .majority_no(carry[k+1])
    );
  end

  assign greater_o = carry[Width];

endmodule
