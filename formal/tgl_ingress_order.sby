# proof: unbounded, smtbmc yices k-induction, depth 6 (job order, RE numbering, layers)
[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40
bmc: mode bmc
bmc: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices

[script]
prove: read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_credit_if.sv tgl_rsc_if.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_ingress_links.sv tgl_ingress_re_formal.sv --top tgl_ingress_re_formal -G CHECKS=0
cover: read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_credit_if.sv tgl_rsc_if.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_ingress_links.sv tgl_ingress_re_formal.sv --top tgl_ingress_re_formal -G CHECKS=0 -G INDUCTION=0
bmc: read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_credit_if.sv tgl_rsc_if.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_ingress_links.sv tgl_ingress_re_formal.sv --top tgl_ingress_re_formal -G CHECKS=0 -G INDUCTION=0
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
