# Fence: admission after the fault, acknowledgments, flow and reset
[tasks]
safety
flow
reset
cover

[options]
safety: mode prove
safety: depth 4
flow: mode prove
flow: depth 14
reset: mode bmc
reset: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS psb_pkg.sv psb_fifo.sv psb_fence.sv psb_fence_formal.sv --top psb_fence_formal
prep -top psb_fence_formal
safety: chformal -assert -remove psb_fence_formal/a_flow psb_fence_formal/a_reset_quiet
flow: chformal -assert -remove psb_fence_formal/a_reset_quiet
reset: chformal -assert -remove psb_fence_formal/a_* psb_fence_formal/l_* %u psb_fence_formal/a_reset_quiet %d

[files]
$RTL/psb_pkg.sv
$RTL/psb_fifo.sv
$RTL/psb_fence.sv
formal/psb_fence_formal.sv
