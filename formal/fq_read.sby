# Resume read table of fq: no read lost or commanded twice
[tasks]
dec1 small
dec2 small
full
cover

[options]
small: mode prove
small: depth 4
full: mode prove
full: depth 4
cover: mode cover
cover: depth 16

# Yices 2.7.0 returns false counterexamples at 16 channels (a one-hot pick
# over 64 places shows two bits set in its traces, and a replay of the trace
# in Yosys passes), so the full size runs on bitwuzla.
[engines]
small: smtbmc yices
cover: smtbmc yices
full: smtbmc bitwuzla

# yosys-slang predefines SYNTHESIS. psb_fifo's SVA is beyond it and stays
# hidden, and formal_defines.sv undefines the macro after it, so that the
# table's own assertions in psb_fq_read are read and proven too.
[script]
dec1: read_slang --single-unit -D FORMAL psb_pkg.sv psb_fq_pkg.sv psb_fifo.sv formal_defines.sv psb_fq_read.sv tb_psb_fq_read_formal.sv --top tb_psb_fq_read_formal -G CHANNELS=2 -G DECODERS=1
dec2: read_slang --single-unit -D FORMAL psb_pkg.sv psb_fq_pkg.sv psb_fifo.sv formal_defines.sv psb_fq_read.sv tb_psb_fq_read_formal.sv --top tb_psb_fq_read_formal -G CHANNELS=2 -G DECODERS=2
full: read_slang --single-unit -D FORMAL psb_pkg.sv psb_fq_pkg.sv psb_fifo.sv formal_defines.sv psb_fq_read.sv tb_psb_fq_read_formal.sv --top tb_psb_fq_read_formal -G CHANNELS=16 -G DECODERS=2
cover: read_slang --single-unit -D FORMAL psb_pkg.sv psb_fq_pkg.sv psb_fifo.sv formal_defines.sv psb_fq_read.sv tb_psb_fq_read_formal.sv --top tb_psb_fq_read_formal -G CHANNELS=2 -G DECODERS=2
prep -top tb_psb_fq_read_formal

[file formal_defines.sv]
`undef SYNTHESIS

[files]
$RTL/psb_pkg.sv
$RTL/psb_fq_pkg.sv
$RTL/psb_fifo.sv
$RTL/psb_fq_read.sv
formal/tb_psb_fq_read_formal.sv
