[tasks]
flops_depth1 prove
flops_depth3 prove
flops_depth4 prove
flops_depth8 prove
ram_depth2 prove
ram_depth5 prove
ram_depth8 prove
flops_depth3_cover flops_depth3 cover
ram_depth5_cover ram_depth5 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc

[script]
flops_depth1: read_slang -D SYNTHESIS -I . uv_fifo.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=0 -G Depth=1
flops_depth3: read_slang -D SYNTHESIS -I . uv_fifo.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=0 -G Depth=3
flops_depth4: read_slang -D SYNTHESIS -I . uv_fifo.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=0 -G Depth=4
flops_depth8: read_slang -D SYNTHESIS -I . uv_fifo.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=0 -G Depth=8
ram_depth2: read_slang -D SYNTHESIS -I . uv_ram_1r1w.sv uv_fifo_ram.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=1 -G Depth=2
ram_depth5: read_slang -D SYNTHESIS -I . uv_ram_1r1w.sv uv_fifo_ram.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=1 -G Depth=5
ram_depth8: read_slang -D SYNTHESIS -I . uv_ram_1r1w.sv uv_fifo_ram.sv uv_fifo_formal.sv --top uv_fifo_formal -G Ram=1 -G Depth=8
prep -top uv_fifo_formal
memory_map

[files]
../rtl/common/uv_assert.svh
../rtl/common/uv_fifo.sv
../rtl/common/uv_fifo_ram.sv
../rtl/common/uv_ram_1r1w.sv
uv_fifo_formal.sv
