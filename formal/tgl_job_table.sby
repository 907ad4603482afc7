# proof: unbounded, abc pdr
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
read_slang tgl_pkg.sv tgl_job_if.sv tgl_ram_sp.sv tgl_job_table.sv tgl_job_table_formal.sv --top tgl_job_table_formal
prep -top tgl_job_table_formal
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
rtl/tgl_ram_sp.sv
rtl/tgl_job_table.sv
formal/tgl_job_table_formal.sv
