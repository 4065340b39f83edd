// Free value chosen once, in the first solver step
module equiv_any_const #(
    parameter Width = 1
) (
    output [Width-1:0] value_o
);

  assign value_o = $anyconst;

endmodule
