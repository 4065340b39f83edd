[tasks]
n2 prove
n3 prove
n4 prove
n5 prove
n7 prove
n4_cover n4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc

[script]
n2: read_slang -D SYNTHESIS -I . uv_arbiter.sv uv_arbiter_formal.sv --top uv_arbiter_formal -G N=2
n3: read_slang -D SYNTHESIS -I . uv_arbiter.sv uv_arbiter_formal.sv --top uv_arbiter_formal -G N=3
n4: read_slang -D SYNTHESIS -I . uv_arbiter.sv uv_arbiter_formal.sv --top uv_arbiter_formal -G N=4
n5: read_slang -D SYNTHESIS -I . uv_arbiter.sv uv_arbiter_formal.sv --top uv_arbiter_formal -G N=5
n7: read_slang -D SYNTHESIS -I . uv_arbiter.sv uv_arbiter_formal.sv --top uv_arbiter_formal -G N=7
prep -top uv_arbiter_formal

[files]
../rtl/common/uv_assert.svh
../rtl/common/uv_arbiter.sv
uv_arbiter_formal.sv
