# Equivalence of uv_hit_filter and mutant m37
[tasks]
prove

[options]
multiclock on
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock --blackboxed-module equiv_first_step --blackboxed-module equiv_any_const -I . uv_pkg.sv uv_clock_gate.sv uv_ram_1p.sv uv_hit_filter.sv uv_hit_filter_m37.sv m37_miter.sv uv_formal_clock_stub.sv equiv_first_step_stub.sv equiv_any_const_stub.sv --top m37_miter
read_verilog -formal -overwrite uv_formal_clock.v equiv_first_step.v equiv_any_const.v
prep -top m37_miter

[files]
../../../formal/uv_formal_clock.v
../../../formal/uv_formal_clock_stub.sv
$EQUIV_RTL/common/uv_assert.svh
$EQUIV_RTL/uv_pkg.sv
$EQUIV_RTL/common/uv_clock_gate.sv
$EQUIV_RTL/common/uv_ram_1p.sv
$EQUIV_RTL/uv_hit_filter.sv
$EQUIV_MUTANT/uv_hit_filter_m37.sv
m37_miter.sv
equiv_miter.svh
equiv_first_step.v
equiv_first_step_stub.sv
equiv_any_const.v
equiv_any_const_stub.sv
