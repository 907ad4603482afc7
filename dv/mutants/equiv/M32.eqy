# proof: unbounded, eqy with k-induction of depth 4 (smtbmc with bitwuzla) on every partition of tgl_invsqrt
# Only the sby strategy is given. eqy's sat strategy passed the partition of pend_ready in RE ingress
# under the fault of M10, whose reset values differ, where sby fails it at step 1, so sat is not used.
[gold]
read_slang -Wno-error=range-oob {gold}/tgl_pkg.sv {gold}/tgl_invsqrt.sv --top tgl_invsqrt
prep -top tgl_invsqrt
memory
flatten

[gate]
read_slang -Wno-error=range-oob {gate}/tgl_pkg.sv {gate}/tgl_invsqrt.sv --top tgl_invsqrt
prep -top tgl_invsqrt
memory
flatten

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
