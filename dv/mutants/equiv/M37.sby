# proof: unbounded, k-induction of depth 4, tree reads cut, resets of two cycles or more
# Outside reset the tree-load valid bits are equal. Inside a reset the faulty copy can raise one for
# a cycle, which writes a level of the tree cache. The cache is not reset and every run reloads all
# its levels before its first RE, so that write never reaches a result.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
tcl {equiv}/tgl_ctx_cut.tcl {gold} tgl_ctx_gold
design -stash gold
tcl {equiv}/tgl_ctx_cut.tcl {gate} tgl_ctx_gate
design -stash gate
design -copy-from gold -as tgl_ctx_gold tgl_ctx_gold
design -copy-from gate -as tgl_ctx_gate tgl_ctx_gate
miter -equiv -flatten -make_outputs -ignore_gold_x tgl_ctx_gold tgl_ctx_gate tgl_ctx_pair
read_slang {gold}/tgl_pkg.sv {equiv}/tgl_ctx_miter.sv --top tgl_ctx_miter
prep -top tgl_ctx_miter
