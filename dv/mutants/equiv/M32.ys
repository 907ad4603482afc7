# proof: unbounded, state-matched equivalence of tgl_invsqrt
# Every flop keeps its name in both copies, so matching them by name and proving each next state
# and output equal proves the two units equal from any common state, reset included.
read_slang -Wno-error=range-oob {gold}/tgl_pkg.sv {gold}/tgl_invsqrt.sv --top tgl_invsqrt
hierarchy -top tgl_invsqrt
proc
memory
opt -fast
flatten
opt_clean
rename tgl_invsqrt gold
design -stash gold

# The fault selects past the end of the valid pipe, which the language allows with a warning.
read_slang -Wno-error=range-oob {gate}/tgl_pkg.sv {gate}/tgl_invsqrt.sv --top tgl_invsqrt
hierarchy -top tgl_invsqrt
proc
memory
opt -fast
flatten
opt_clean
rename tgl_invsqrt gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
