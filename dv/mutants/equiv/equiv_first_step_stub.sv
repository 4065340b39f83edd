// Declaration of equiv_first_step for read_slang
module equiv_first_step (
    output logic first_o
);
endmodule
