# proof: unbounded, k-induction of depth 2 that every port is equal, ITER_EN 1 and 0, from any common state, no reset condition
# A reset sets pend_ready to 1 in the faulty copy and to 0 in the original, and clears pend_valid in
# both. trigger_go reads pend_ready only together with pend_valid, and the first cycle out of reset
# loads pend_ready from the same terms in both copies, so a reset of any length leaves the copies
# equal. The miter asserts that every port and every other register is equal, and that pend_ready
# is equal while pend_valid is set. Nothing is cut. Bitwuzla is used because yices did not close
# the ITER_EN 1 induction within ten minutes.
[tasks]
prove_iter
prove_noiter
cover

[options]
prove_iter: mode prove
prove_iter: depth 2
prove_noiter: mode prove
prove_noiter: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
~prove_noiter: tcl {equiv}/tgl_ingress_re_read.tcl {gold} tgl_ingress_re_gold 1
prove_noiter: tcl {equiv}/tgl_ingress_re_read.tcl {gold} tgl_ingress_re_gold 0
design -stash gold
~prove_noiter: tcl {equiv}/tgl_ingress_re_read.tcl {gate} tgl_ingress_re_gate 1
prove_noiter: tcl {equiv}/tgl_ingress_re_read.tcl {gate} tgl_ingress_re_gate 0
design -stash gate
design -copy-from gold -as tgl_ingress_re_gold tgl_ingress_re_gold
design -copy-from gate -as tgl_ingress_re_gate tgl_ingress_re_gate
# Every register held by both copies becomes a port, so the miter compares the state as well. The
# register of the fault is left out and compared in the miter only where trigger_go reads it.
expose -dff -shared tgl_ingress_re_gold/w:* tgl_ingress_re_gate/w:* w:pend_ready %d
miter -equiv -flatten -make_outputs tgl_ingress_re_gold tgl_ingress_re_gate tgl_ingress_re_pair
expose w:gold.pend_ready w:gate.pend_ready
read_slang {equiv}/tgl_ingress_re_miter.sv --top tgl_ingress_re_miter
prep -top tgl_ingress_re_miter
