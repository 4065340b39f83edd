// High in the first solver step only
module equiv_first_step (
    output first_o
);

  reg first_q = 1'b1;

  always @($global_clock) first_q <= 1'b0;

  assign first_o = first_q;

endmodule
