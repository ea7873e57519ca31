# Equivalence of row m34: psb_resume_fetch against its mutant, through the slot renumbering
[tasks]
large large_run
small small_run
large_pdr large_run pdr
small_pdr small_run pdr

[options]
mode prove
~pdr: depth 2

[engines]
~pdr: smtbmc yices
pdr: abc pdr

[script]
large_run: read_slang -D SYNTHESIS -G DECODERS=2 psb_pkg.sv psb_resume_pkg.sv psb_fifo.sv psb_resume_fetch.sv psb_resume_fetch_m34.sv m34_miter.sv --top psb_resume_fetch_m34_miter
small_run: read_slang -D SYNTHESIS -G DECODERS=1 psb_pkg.sv psb_resume_pkg.sv psb_fifo.sv psb_resume_fetch.sv psb_resume_fetch_m34.sv m34_miter.sv --top psb_resume_fetch_m34_miter
prep -top psb_resume_fetch_m34_miter
# pdr gets the port check only and has to find the renumbering itself
pdr: chformal -assert -remove psb_resume_fetch_m34_miter/a_renumbered

[files]
$RTL/psb_pkg.sv
$RTL/psb_resume_pkg.sv
$M34_COPIES/psb_fifo.sv
$M34_COPIES/psb_resume_fetch.sv
$M34_COPIES/psb_resume_fetch_m34.sv
dv/mutants/m34_miter.sv
