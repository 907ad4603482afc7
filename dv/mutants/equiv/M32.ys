# proof: unbounded, state-matched equivalence of the valid pipe of tgl_invsqrt, with its datapath shown
# apart from the valid pipe
# The fault is on the line of the valid pipe. The datapath registers load every cycle and read no valid
# bit, which the selection below asserts on both copies, so the datapath and out_value are the same
# logic in both. With out_value removed, every flop keeps its name in both copies, and matching them by
# name and proving each next state and out_valid equal proves the two units equal from any common
# state, reset included. Proving the datapath bit by bit as well ran past the time limit when the
# unit took five steps a stage.
read_slang -Wno-error=range-oob {gold}/tgl_pkg.sv {gold}/tgl_invsqrt.sv --top tgl_invsqrt
hierarchy -top tgl_invsqrt
proc
memory
opt -fast
flatten
opt_clean
select -assert-none w:out_value %ci* w:valid_pipe %i
select -assert-none w:out_value %ci* w:in_valid %i
delete -port w:out_value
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
select -assert-none w:out_value %ci* w:valid_pipe %i
select -assert-none w:out_value %ci* w:in_valid %i
delete -port w:out_value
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
