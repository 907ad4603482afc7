# proof: unbounded, smtbmc bitwuzla k-induction, depth 3 (job order, RE numbering, layers, framing)
[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 44
bmc: mode bmc
bmc: depth 44

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: abc bmc3

[script]
prove: read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_res_if.sv tgl_credit_if.sv tgl_ctl_if.sv tgl_evt_if.sv tgl_rsc_if.sv tgl_iter_res_if.sv tgl_ram_sp.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_egress.sv tgl_ingress_links.sv tgl_order_formal.sv --top tgl_order_formal
cover: read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_res_if.sv tgl_credit_if.sv tgl_ctl_if.sv tgl_evt_if.sv tgl_rsc_if.sv tgl_iter_res_if.sv tgl_ram_sp.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_egress.sv tgl_ingress_links.sv tgl_order_formal.sv --top tgl_order_formal -G INDUCTION=0
bmc: read_slang tgl_pkg.sv tgl_job_if.sv tgl_ctx_re_if.sv tgl_re_if.sv tgl_res_if.sv tgl_credit_if.sv tgl_ctl_if.sv tgl_evt_if.sv tgl_rsc_if.sv tgl_iter_res_if.sv tgl_ram_sp.sv tgl_fifo.sv tgl_ingress_re_rsc.sv tgl_ingress_re.sv tgl_egress.sv tgl_ingress_links.sv tgl_order_formal.sv --top tgl_order_formal -G INDUCTION=0
prep -top tgl_order_formal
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
rtl/tgl_res_if.sv
rtl/tgl_credit_if.sv
rtl/tgl_ctl_if.sv
rtl/tgl_evt_if.sv
rtl/tgl_rsc_if.sv
rtl/tgl_iter_res_if.sv
rtl/tgl_ram_sp.sv
rtl/tgl_fifo.sv
rtl/tgl_ingress_re_rsc.sv
rtl/tgl_ingress_re.sv
rtl/tgl_egress.sv
formal/tgl_ingress_links.sv
formal/tgl_order_formal.sv
