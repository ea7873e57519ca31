# Write-cache queue: class counts and list membership
[tasks]
lists
cover

[options]
lists: mode prove
lists: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS psb_pkg.sv psb_ram_sp.sv psb_fifo.sv psb_wcq_walk.sv psb_wcq.sv psb_wcq_formal.sv --top psb_wcq_formal
prep -top psb_wcq_formal

[files]
$RTL/psb_pkg.sv
$RTL/psb_ram_sp.sv
$RTL/psb_fifo.sv
$RTL/psb_wcq_walk.sv
$RTL/psb_wcq.sv
formal/psb_wcq_formal.sv
