// Common body of a mutant miter, included after both copies

logic first_step;

equiv_first_step u_first_step (.first_o(first_step));

// Start in reset. Later resets are left free.
logic first_q = 1'b1;

always_ff @(posedge clk_i) begin
  first_q <= 1'b0;
end

always_comb begin
  if (first_q) begin
    assume (!rst_ni);
  end
end

// Every port in every step
always_comb begin
  ports : assert (original == mutant);
end

// A register that is equal in both copies. Every register but the mutated one
// gets one, because the induction needs them as lemmas.
`define SAME(label, name) \
  always_comb begin \
    label: assert (u_original.name == u_mutant.name); \
  end

// Flops and latches without reset power up equal, because the mutant is the
// same flops with one reset value changed
`define START(label, name) \
  always_comb begin \
    if (first_step) begin \
      assume (u_original.name == u_mutant.name); \
    end \
    label: assert (u_original.name == u_mutant.name); \
  end
