# Equivalence of uv_db_stream_walk and mutant m31, both builds
[tasks]
protein
nucleotide

[options]
multiclock on
mode prove
depth 4

[engines]
smtbmc

[script]
protein: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock --blackboxed-module equiv_first_step -I . uv_pkg.sv uv_clock_gate.sv uv_fifo.sv uv_db_stream_walk.sv uv_db_stream_walk_m31.sv m31_miter.sv uv_formal_clock_stub.sv equiv_first_step_stub.sv --top m31_miter -G Build=BUILD_PROTEIN
nucleotide: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock --blackboxed-module equiv_first_step -I . uv_pkg.sv uv_clock_gate.sv uv_fifo.sv uv_db_stream_walk.sv uv_db_stream_walk_m31.sv m31_miter.sv uv_formal_clock_stub.sv equiv_first_step_stub.sv --top m31_miter -G Build=BUILD_NUCLEOTIDE
read_verilog -formal -overwrite uv_formal_clock.v equiv_first_step.v
prep -top m31_miter
memory_map

[files]
../../../formal/uv_formal_clock.v
../../../formal/uv_formal_clock_stub.sv
$EQUIV_RTL/common/uv_assert.svh
$EQUIV_RTL/uv_pkg.sv
$EQUIV_RTL/common/uv_clock_gate.sv
$EQUIV_RTL/common/uv_fifo.sv
$EQUIV_RTL/uv_db_stream_walk.sv
$EQUIV_MUTANT/uv_db_stream_walk_m31.sv
m31_miter.sv
equiv_miter.svh
equiv_first_step.v
equiv_first_step_stub.sv
