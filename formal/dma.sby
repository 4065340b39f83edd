[tasks]
reads prove_kind
writes prove_kind
beats prove_beats
cover
bmc

[options]
multiclock on
prove_kind: mode prove
prove_kind: depth 8
prove_beats: mode prove
prove_beats: depth 20
cover: mode cover
cover: depth 88
bmc: mode bmc
bmc: depth 40

[engines]
prove_kind: smtbmc
prove_beats: smtbmc
cover: smtbmc
bmc: smtbmc

[script]
reads: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_arbiter.sv uv_fifo.sv uv_ram_pkg.sv uv_ram_1r1w.sv uv_clock_gate.sv uv_request_reg.sv uv_dma_outbuf.sv uv_dma_rd.sv uv_dma_wr.sv uv_dma.sv uv_dma_formal.sv uv_formal_clock_stub.sv --top uv_dma_formal -G CheckWrites=0 -G CheckBeats=0
writes: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_arbiter.sv uv_fifo.sv uv_ram_pkg.sv uv_ram_1r1w.sv uv_clock_gate.sv uv_request_reg.sv uv_dma_outbuf.sv uv_dma_rd.sv uv_dma_wr.sv uv_dma.sv uv_dma_formal.sv uv_formal_clock_stub.sv --top uv_dma_formal -G CheckReads=0 -G CheckBeats=0
beats: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_arbiter.sv uv_fifo.sv uv_ram_pkg.sv uv_ram_1r1w.sv uv_clock_gate.sv uv_request_reg.sv uv_dma_outbuf.sv uv_dma_rd.sv uv_dma_wr.sv uv_dma.sv uv_dma_formal.sv uv_formal_clock_stub.sv --top uv_dma_formal -G CheckReads=0 -G CheckWrites=0
cover: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_arbiter.sv uv_fifo.sv uv_ram_pkg.sv uv_ram_1r1w.sv uv_clock_gate.sv uv_request_reg.sv uv_dma_outbuf.sv uv_dma_rd.sv uv_dma_wr.sv uv_dma.sv uv_dma_formal.sv uv_formal_clock_stub.sv --top uv_dma_formal
bmc: read_slang -D SYNTHESIS --blackboxed-module uv_formal_clock -I . uv_pkg.sv uv_arbiter.sv uv_fifo.sv uv_ram_pkg.sv uv_ram_1r1w.sv uv_clock_gate.sv uv_request_reg.sv uv_dma_outbuf.sv uv_dma_rd.sv uv_dma_wr.sv uv_dma.sv uv_dma_formal.sv uv_formal_clock_stub.sv --top uv_dma_formal
read_verilog -formal -overwrite uv_formal_clock.v
prep -top uv_dma_formal
memory_map

[files]
uv_formal_clock.v
uv_formal_clock_stub.sv
../rtl/common/uv_assert.svh
../rtl/uv_pkg.sv
../rtl/common/uv_arbiter.sv
../rtl/common/uv_fifo.sv
../rtl/common/uv_ram_pkg.sv
../rtl/common/uv_ram_1r1w.sv
../rtl/common/uv_clock_gate.sv
../rtl/common/uv_request_reg.sv
../rtl/uv_dma_outbuf.sv
../rtl/uv_dma_rd.sv
../rtl/uv_dma_wr.sv
../rtl/uv_dma.sv
uv_dma_formal.sv
