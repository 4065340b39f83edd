// Declaration of uv_formal_clock for read_slang
module uv_formal_clock (
    input logic clk_i
);
endmodule
