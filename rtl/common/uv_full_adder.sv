// Full adder cell wrapper, both outputs inverted as in the library cell
module uv_full_adder (
    input  logic a_i,
    input  logic b_i,
    input  logic carry_i,
    output logic carry_no,
    output logic sum_no
);

`ifdef UV_ASAP7_MACROS

  FAx1_ASAP7_75t_R u_cell (
      .A  (a_i),
      .B  (b_i),
      .CI (carry_i),
      .CON(carry_no),
      .SN (sum_no)
  );

`else

  assign carry_no = !((a_i && b_i) || (a_i && carry_i) || (b_i && carry_i));
  assign sum_no   = !(a_i ^ b_i ^ carry_i);

`endif

endmodule
