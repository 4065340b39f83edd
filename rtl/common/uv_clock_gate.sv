// Clock gate wrapper
module uv_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef UV_ASAP7_CLKGATE

  OPENROAD_CLKGATE u_cell (
      .CK (clk_i),
      .E  (en_i | test_en_i),
      .GCK(clk_o)
  );

`else

  // Latch-based model, transparent while the clock is low
  logic en_latched;

  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;

`endif

endmodule
