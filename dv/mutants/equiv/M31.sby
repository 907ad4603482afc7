# proof: unbounded, abc pdr, arithmetic of the loop cut, from any common state, resets of two cycles or more
# The fault lets stage 3 take the valid bit of stage 2 in a flush without a reset and in a reset
# without a flush. A flush needs stage 5 valid, and issues are an even number of cycles apart, so
# stage 2 is empty at every flush. The invariant task proves that on the original loop, and the
# miter task assumes it and proves both copies equal. A reset of two cycles or more clears stage 2
# in its first cycle, so a wrong stage 3 lasts only into the second, where nothing reads it.
# clean_end and clean_overflow are left free. A clean-up starts only at a flush or after an aborted
# swap, when the pipeline is empty, and the run after it issues every other cycle as after a start.
# The copies start from any common state, because the miter compares every register but s3_valid,
# and some of them have no reset.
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
# Every register held by both copies becomes a port, so the miter compares the state as well. The
# valid bit of stage 3 is left out and compared in the miter outside reset.
~invariant: delete -port tgl_lll_gold/w:obs_s3_valid tgl_lll_gate/w:obs_s3_valid
~invariant: expose -dff -shared tgl_lll_gold/w:* tgl_lll_gate/w:* w:obs_s3_valid %d
~invariant: miter -equiv -flatten -make_outputs tgl_lll_gold tgl_lll_gate tgl_lll_pair
~invariant: expose w:gold.obs_s3_valid w:gate.obs_s3_valid
~invariant: read_slang {gold}/tgl_pkg.sv {gold}/tgl_lll_pkg.sv {equiv}/tgl_lll_env.sv {equiv}/tgl_lll_miter.sv --top tgl_lll_miter
~invariant: prep -top tgl_lll_miter
