// Declaration of equiv_any_const for read_slang
module equiv_any_const #(
    parameter int unsigned Width = 1
) (
    output logic [Width-1:0] value_o
);
endmodule
