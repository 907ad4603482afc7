# proof: unbounded, abc pdr (lanes, pacing, credits)
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_credit_if.sv tgl_rsc_if.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_ingress_links.sv tgl_ingress_re_formal.sv --top tgl_ingress_re_formal -G CHECKS=1
prep -top tgl_ingress_re_formal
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
rtl/tgl_job_if.sv
rtl/tgl_ctx_re_if.sv
rtl/tgl_re_if.sv
rtl/tgl_credit_if.sv
rtl/tgl_rsc_if.sv
rtl/tgl_fifo.sv
rtl/tgl_ingress_re_rsc.sv
rtl/tgl_ingress_re.sv
formal/tgl_ingress_links.sv
formal/tgl_ingress_re_formal.sv
