// Clock toggles on every solver step
module uv_formal_clock (
    input clk_i
);

  reg clk_prev;

  always @($global_clock) clk_prev <= clk_i;

  always @* assume (clk_i != clk_prev);

endmodule
