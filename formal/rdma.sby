# DRAM read port: the lane turn when both lanes ask
[tasks]
turn
cover

[options]
turn: mode prove
turn: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS psb_pkg.sv psb_fifo.sv psb_ram_1r1w.sv psb_rdma_lane.sv psb_rdma.sv psb_rdma_formal.sv --top psb_rdma_formal
prep -top psb_rdma_formal

[files]
$RTL/psb_pkg.sv
$RTL/psb_fifo.sv
$RTL/psb_ram_1r1w.sv
$RTL/psb_rdma_lane.sv
$RTL/psb_rdma.sv
formal/psb_rdma_formal.sv
