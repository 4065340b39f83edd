[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc
cover: smtbmc

[script]
read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_clock_gate.sv uv_regs.sv uv_regs_formal.sv uv_formal_clock_stub.sv --top uv_regs_formal
read_verilog -formal -overwrite uv_formal_clock.v
prep -top uv_regs_formal
memory_map

[files]
uv_formal_clock.v
uv_formal_clock_stub.sv
../rtl/common/uv_assert.svh
../rtl/uv_pkg.sv
../rtl/common/uv_clock_gate.sv
../rtl/uv_regs.sv
uv_regs_formal.sv
