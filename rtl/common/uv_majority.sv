// Inverting majority cell wrapper
module uv_majority (
    input  logic a_i,
    input  logic b_i,
    input  logic c_i,
    output logic majority_no
);

`ifdef UV_ASAP7_MACROS

  MAJIxp5_ASAP7_75t_R u_cell (
      .A(a_i),
      .B(b_i),
      .C(c_i),
      .Y(majority_no)
  );

`else

  assign majority_no = !((a_i && b_i) || (a_i && c_i) || (b_i && c_i));

`endif

endmodule
