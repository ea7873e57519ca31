-F psb_common.f
psb_top_large.sv
