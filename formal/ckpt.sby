# Checkpoint: the seal waits for every page it lists
[tasks]
seal
cover

[options]
seal: mode prove
seal: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS psb_pkg.sv psb_crc_pkg.sv psb_fifo.sv psb_ram_1r1w.sv psb_ckpt_status.sv psb_ckpt_journal.sv psb_ckpt_seal.sv psb_ckpt_chain.sv psb_ckpt_fill.sv psb_ckpt_job.sv psb_ckpt.sv psb_ckpt_formal.sv --top psb_ckpt_formal
prep -top psb_ckpt_formal

[files]
$RTL/psb_pkg.sv
$RTL/psb_crc_pkg.sv
$RTL/psb_fifo.sv
$RTL/psb_ram_1r1w.sv
$RTL/psb_ckpt_status.sv
$RTL/psb_ckpt_journal.sv
$RTL/psb_ckpt_seal.sv
$RTL/psb_ckpt_chain.sv
$RTL/psb_ckpt_fill.sv
$RTL/psb_ckpt_job.sv
$RTL/psb_ckpt.sv
formal/psb_ckpt_formal.sv
