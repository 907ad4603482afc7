# proof: unbounded, abc pdr
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang tgl_pkg.sv tgl_ctx_state.sv tgl_ctx_state_formal.sv --top tgl_ctx_state_formal
prep -top tgl_ctx_state_formal

[files]
rtl/tgl_pkg.sv
rtl/tgl_ctx_state.sv
formal/tgl_ctx_state_formal.sv
