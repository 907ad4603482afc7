# proof: unbounded, abc pdr, arithmetic of the loop cut, resets of two cycles or more
# The fault lets stage 3 take the valid bit of stage 2 in a flush without a reset and in a reset
# without a flush. A flush needs stage 5 valid, and issues are an even number of cycles apart, so
# stage 2 is empty at every flush. The invariant task proves that on the original loop, and the
# miter task assumes it and proves both copies equal. A reset of two cycles or more clears stage 2
# in its first cycle, so a wrong stage 3 lasts only into the second, where nothing reads it.
[tasks]
invariant
miter
cover

[options]
invariant: mode prove
miter: mode prove
cover: mode cover
cover: depth 40

[engines]
invariant: abc pdr
miter: abc pdr
cover: smtbmc yices

[script]
tcl {equiv}/tgl_lll_cut.tcl {gold} tgl_lll_gold
design -stash gold
~invariant: tcl {equiv}/tgl_lll_cut.tcl {gate} tgl_lll_gate
~invariant: design -stash gate
design -copy-from gold -as tgl_lll_gold tgl_lll_gold
~invariant: design -copy-from gate -as tgl_lll_gate tgl_lll_gate
invariant: read_slang {gold}/tgl_pkg.sv {gold}/tgl_lll_pkg.sv {equiv}/tgl_lll_env.sv {equiv}/tgl_lll_invariant.sv --top tgl_lll_invariant
invariant: prep -top tgl_lll_invariant
~invariant: read_slang {gold}/tgl_pkg.sv {gold}/tgl_lll_pkg.sv {equiv}/tgl_lll_env.sv {equiv}/tgl_lll_miter.sv --top tgl_lll_miter
~invariant: prep -top tgl_lll_miter
