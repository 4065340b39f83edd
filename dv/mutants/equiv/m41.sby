# Equivalence of uv_traceback_seek and mutant m41
[tasks]
prove

[options]
multiclock on
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock --blackboxed-module equiv_first_step -I . uv_pkg.sv uv_traceback_seek.sv uv_traceback_seek_m41.sv m41_miter.sv uv_formal_clock_stub.sv equiv_first_step_stub.sv --top m41_miter
read_verilog -formal -overwrite uv_formal_clock.v equiv_first_step.v
prep -top m41_miter

[files]
../../../formal/uv_formal_clock.v
../../../formal/uv_formal_clock_stub.sv
$EQUIV_RTL/common/uv_assert.svh
$EQUIV_RTL/uv_pkg.sv
$EQUIV_RTL/uv_traceback_seek.sv
$EQUIV_MUTANT/uv_traceback_seek_m41.sv
m41_miter.sv
equiv_miter.svh
equiv_first_step.v
equiv_first_step_stub.sv
