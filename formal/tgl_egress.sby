# proof: unbounded, smtbmc bitwuzla k-induction, depth 12
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang tgl_pkg.sv tgl_ctl_if.sv tgl_res_if.sv tgl_credit_if.sv tgl_job_if.sv tgl_evt_if.sv tgl_iter_res_if.sv tgl_ram_sp.sv tgl_egress.sv tgl_egress_formal.sv --top tgl_egress_formal
prep -top tgl_egress_formal
# Cut every bit outside the cone of the checks, because the solver otherwise carries the unread datapath.
flatten
memory_map
opt -fast
techmap
opt -fast
splitnets -driver -format __
setattr -unset hdlname
select -set coi t:$check %ci*
delete @coi %n
opt_clean

[files]
rtl/tgl_pkg.sv
rtl/tgl_ctl_if.sv
rtl/tgl_res_if.sv
rtl/tgl_credit_if.sv
rtl/tgl_job_if.sv
rtl/tgl_evt_if.sv
rtl/tgl_iter_res_if.sv
rtl/tgl_ram_sp.sv
rtl/tgl_egress.sv
formal/tgl_egress_formal.sv
