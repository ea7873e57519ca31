# Equivalence of row m03: gold/ holds rtl/, gate/ holds rtl/ with the row applied
[gold]
read_slang -D SYNTHESIS gold/psb_pkg.sv gold/psb_crc_pkg.sv gold/psb_resume_pkg.sv gold/psb_ram_pkg.sv gold/psb_ram_hold.sv gold/psb_ram_1r1w.sv gold/psb_resume_newest.sv gold/psb_resume_result.sv gold/psb_resume_walk.sv gold/psb_resume_seal.sv gold/psb_resume_scan.sv --top psb_resume_scan
prep -top psb_resume_scan
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS gate/psb_pkg.sv gate/psb_crc_pkg.sv gate/psb_resume_pkg.sv gate/psb_ram_pkg.sv gate/psb_ram_hold.sv gate/psb_ram_1r1w.sv gate/psb_resume_newest.sv gate/psb_resume_result.sv gate/psb_resume_walk.sv gate/psb_resume_seal.sv gate/psb_resume_scan.sv --top psb_resume_scan
prep -top psb_resume_scan
memory_map
opt_clean

[strategy sat]
use sat
depth 5
