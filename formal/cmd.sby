[tasks]
select prove_kind
abort prove_kind
cover
bmc

[options]
multiclock on
prove_kind: mode prove
prove_kind: depth 8
cover: mode cover
cover: depth 80
bmc: mode bmc
bmc: depth 60

[engines]
prove_kind: smtbmc
cover: smtbmc
bmc: smtbmc

[script]
select: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_clock_gate.sv uv_cmd.sv uv_cmd_formal.sv uv_formal_clock_stub.sv --top uv_cmd_formal -G CheckAbort=0
abort: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_clock_gate.sv uv_cmd.sv uv_cmd_formal.sv uv_formal_clock_stub.sv --top uv_cmd_formal -G CheckSelect=0
cover: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_clock_gate.sv uv_cmd.sv uv_cmd_formal.sv uv_formal_clock_stub.sv --top uv_cmd_formal
bmc: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_clock_gate.sv uv_cmd.sv uv_cmd_formal.sv uv_formal_clock_stub.sv --top uv_cmd_formal
read_verilog -formal -overwrite uv_formal_clock.v
prep -top uv_cmd_formal
memory_map

[files]
uv_formal_clock.v
uv_formal_clock_stub.sv
../rtl/common/uv_assert.svh
../rtl/uv_pkg.sv
../rtl/common/uv_clock_gate.sv
../rtl/uv_cmd.sv
uv_cmd_formal.sv
