[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc

[script]
read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock uv_formal_clock_stub.sv uv_clock_gate.sv uv_clock_gate_formal.sv --top uv_clock_gate_formal
read_verilog -formal -overwrite uv_formal_clock.v
prep -top uv_clock_gate_formal

[files]
uv_formal_clock.v
uv_formal_clock_stub.sv
../rtl/common/uv_clock_gate.sv
uv_clock_gate_formal.sv
