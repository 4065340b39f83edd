[tasks]
taps3_depth4 prove
taps2_depth2 prove
fair_bmc bmc
taps2_depth2_cover taps2_depth2 cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc
bmc: smtbmc
cover: smtbmc

[script]
taps3_depth4: read_slang -D SYNTHESIS -I . uv_pkg.sv uv_arbiter.sv uv_ram_1r1w.sv uv_boundary_store.sv uv_boundary_collect.sv uv_boundary_collect_formal.sv --top uv_boundary_collect_formal -G Taps=3 -G Depth=4 -G ResultDepth=4 -G CheckWait=0
taps2_depth2: read_slang -D SYNTHESIS -I . uv_pkg.sv uv_arbiter.sv uv_ram_1r1w.sv uv_boundary_store.sv uv_boundary_collect.sv uv_boundary_collect_formal.sv --top uv_boundary_collect_formal -G Taps=2 -G Depth=2 -G ResultDepth=3 -G CheckWait=0
fair_bmc: read_slang -D SYNTHESIS -I . uv_pkg.sv uv_arbiter.sv uv_ram_1r1w.sv uv_boundary_store.sv uv_boundary_collect.sv uv_boundary_collect_formal.sv --top uv_boundary_collect_formal -G Taps=3 -G Depth=2 -G ResultDepth=4
prep -top uv_boundary_collect_formal
memory_map

[files]
../rtl/common/uv_assert.svh
../rtl/uv_pkg.sv
../rtl/common/uv_arbiter.sv
../rtl/common/uv_ram_1r1w.sv
../rtl/uv_boundary_store.sv
../rtl/uv_boundary_collect.sv
uv_boundary_collect_formal.sv
