# proof: unbounded, k-induction of depth 1 on a miter with its invariant, boundary directions cut, resets of one cycle or more
# The fault adds a boundary operation of stage 0 in the first cycle after a reset. It carries no
# valid token, and it writes only stage-0 direction registers that the stage-0 start 15 cycles later
# writes again before any valid cell reads them. The miter proves the cells and the control outputs
# equal together with an invariant that makes them inductive: every reset register holds rst_n of
# the last cycle, the phase, the tokens and the boundary starts follow from the cycles since the
# reset registers were low, a valid cell operation finds the valid boundary operation of its row a
# fixed number of positions ahead, and a direction register group whose last writer was valid holds
# the same value in both copies, the lag registers of every unit included.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
tcl {equiv}/tgl_qrd_cut.tcl {gold} {equiv} tgl_qrd_gold
design -stash gold
tcl {equiv}/tgl_qrd_cut.tcl {gate} {equiv} tgl_qrd_gate
design -stash gate
design -copy-from gold -as tgl_qrd_gold tgl_qrd_gold
design -copy-from gate -as tgl_qrd_gate tgl_qrd_gate
read_slang --unroll-limit 100000 {gold}/tgl_pkg.sv {gold}/tgl_qrd_sched_pkg.sv {gold}/tgl_qrd_pkg.sv {equiv}/tgl_qrd_miter.sv --top tgl_qrd_miter
prep -top tgl_qrd_miter
