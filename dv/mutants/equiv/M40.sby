# proof: bounded, abc bmc3 to 36 cycles from a reset, boundary directions cut
# The fault only adds direction writes of stage 0 by an operation that starts in the first cycle
# after a reset and ends 17 cycles later. The stage-0 start 15 cycles after the reset rewrites every
# one of those directions, so a cell could only read a stale one in the first 33 cycles after the
# reset. A reset held longer than two cycles repeats the same state, so 36 cycles cover them all.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
tcl {equiv}/tgl_qrd_cut.tcl {gold} {equiv} tgl_qrd_gold
design -stash gold
tcl {equiv}/tgl_qrd_cut.tcl {gate} {equiv} tgl_qrd_gate
design -stash gate
design -copy-from gold -as tgl_qrd_gold tgl_qrd_gold
design -copy-from gate -as tgl_qrd_gate tgl_qrd_gate
read_slang {gold}/tgl_pkg.sv {gold}/tgl_qrd_sched_pkg.sv {gold}/tgl_qrd_pkg.sv {equiv}/tgl_qrd_miter.sv --top tgl_qrd_miter
prep -top tgl_qrd_miter
