# Layout blocks of the large build, in the order `make pnr` runs them
#
# PNR_MODULE_<block>   module of a block that is not named after it
# PNR_PARAMS_<module>  parameters at the large build, as a Tcl list of name
#                      and value. Where a block has none, its defaults are
#                      the large build's and its parent passes the same.
# PNR_UTIL_<module>    core utilization in percent, default 40, and 30 for
#                      a block placed in another as a macro
# PNR_DENSITY_<module> global placement density, default the platform's
# PNR_DIE_<module>, PNR_CORE_<module>  die and core area (x1 y1 x2 y2, µm)
#                      in place of the utilization
# PNR_MACROS_<module>  blocks laid out before this one and placed in it as
#                      macros, from their abstracts
# PNR_LATENCY_<module> early and late source latency of the unit clock (ps),
#                      the earliest BC and latest WC insertion delay of the
#                      block's own clock tree in an earlier run, default
#                      60 123 (psb_bchdec_syn), and optionally the latest BC
#                      figure as the outputs' late capture edge
# PNR_HOLD_MARGIN_<module> hold slack that repair aims for (ps), default 20
# PNR_GRT_HOLD_MARGIN_<module> the same for the repair at the updated unit
#                      clock after global routing, default PNR_HOLD_MARGIN
# PNR_HALO_<module>    halo around each macro (x y, µm), default 2 2
# PNR_ROWS_HALO_<module> room without rows around each macro (x y, µm),
#                      default the platform's 2 2
# PNR_MACRO_PLACEMENT_<module> script in syn/ that places the macros in
#                      place of the macro placer
# PNR_CTS_ARGS_<module> options added to clock tree synthesis
# PNR_TREE_UPDATE_<module> 0 to keep the unit clock at PNR_LATENCY through
#                      repair, default 1 (moved to the built tree after
#                      clock tree synthesis and after global routing)
# PNR_GRT_REROUTE_<module> 1 to skip the flow's repair in global routing and
#                      route the block again after the repair at the updated
#                      unit clock, default 0 (routed incrementally)
#
# A block past 40,000 cells may be laid out at reduced sizes or unit by unit,
# so the decoder and the flash queue are laid out as their large submodules
# and then as the rest of the unit with those submodules as macros. The two
# decoders and the two encoder lanes are identical, so each is laid out once.

PNR_BLOCKS = \
	psb_bchdec_syn psb_bchenc \
	psb_bchdec_chien psb_bchdec_bm psb_bchdec \
	psb_fq_done psb_fq_die psb_fq psb_fq_small \
	psb_resume psb_ckpt psb_regs psb_rdma \
	psb_fence psb_pwrmon psb_seq psb_wcq

# decoder, as syndromes, Berlekamp-Massey, Chien search and the rest
PNR_MACROS_psb_bchdec = psb_bchdec_syn psb_bchdec_bm psb_bchdec_chien
# With halos of 2 µm the three chunk buffers sat in a column at the die
# edge, with their pins facing a channel 4 µm wide next to the syndrome
# block. Nearly every detailed routing violation of the first run was in
# that corner, and the router never got below 355.
PNR_HALO_psb_bchdec = 6 6
# Clock tree synthesis on the placement of its second run, before repair and
# on placement parasitics, gave 238.6 to 436.2 ps at BC and 354.4 to
# 501.6 ps at WC, with the clock pins of the macro blocks at the late end.
PNR_LATENCY_psb_bchdec = 239 502 436
PNR_CTS_ARGS_psb_bchdec = -macro_clustering_size 1 -macro_clustering_max_diameter 20
PNR_DIE_psb_bchdec = 0 0 298 232
PNR_CORE_psb_bchdec = 5 5 293 227
PNR_MACRO_PLACEMENT_psb_bchdec = bchdec_macros.tcl

# The Chien search's own clock tree measured 143 to 181 ps at BC and 232 to
# 286 ps at WC in its routed layout at 35%, and at the top the flops across
# its ports sit behind a tree balanced to it.
PNR_LATENCY_psb_bchdec_chien = 143 286 181
# The routed design lost 24.4 ps of hold slack against the estimate at
# o_res_mask[30], a flop-driven output, so repair aims higher here.
PNR_HOLD_MARGIN_psb_bchdec_chien = 40
# At 43% and the platform's density of 0.60 the placer saw 10% of its
# routing tiles over capacity and the detailed router still had 7,000
# violations after 50 minutes, so the cells are spread further (3% of the
# tiles over capacity at these settings). As a macro block it routes on
# two layers fewer, so it is spread further again.
PNR_UTIL_psb_bchdec_chien    = 25
PNR_DENSITY_psb_bchdec_chien = 0.35

# flash queue, as completion and die tables and the rest of the unit. The
# tables sit inside psb_fq_place, which is flattened into its parent,
# because a macro block routes below M6 and cannot hold macro blocks itself.
PNR_PARAMS_psb_fq_done = CHANNELS 16 LANES 2
PNR_PARAMS_psb_fq_die  = CHANNELS 16 DIES 4
PNR_PARAMS_psb_fq      = CHANNELS 16 DIES 4 LANES 2 DECODERS 2 MAX_PAGES 2304 ENTRIES 8192
PNR_MACROS_psb_fq      = psb_fq_done psb_fq_die
# With halos of 2 µm the macro placer lined up the register files along the
# die edge 4 µm apart, with no rows between them, and clock tree synthesis
# put two leaf buffers for their clock pins into those gaps, more than 100
# rows from the nearest row, where detailed placement cannot reach.
PNR_HALO_psb_fq        = 6 6
# The macro placer spread the in-flight table's register files over every
# edge of a die 256 µm wide, and the tree that reached them came out at 369
# to 635 ps at BC before repair. The macros are placed by hand with their
# clock pins close together, each macro clock pin gets its own branch of the
# tree, and the unit clock takes the built tree after clock tree synthesis,
# so no figures from that run are kept. On a die of 230 by 220 µm the tree
# spread over 101 ps but global routing stopped with congestion over the
# macros. On this die it spreads over 210 ps and hold repair stops short
# in clock tree synthesis, and on the walk across all dies global routing
# does not converge and o_rreq_ready misses setup (doc/layout.rst).
PNR_DIE_psb_fq             = 0 0 270 260
PNR_CORE_psb_fq            = 5 5 265 255
PNR_GRT_REROUTE_psb_fq     = 1
PNR_GRT_HOLD_MARGIN_psb_fq = 40
PNR_MACRO_PLACEMENT_psb_fq = fq_macros.tcl
PNR_CTS_ARGS_psb_fq        = -macro_clustering_size 2 -macro_clustering_max_diameter 20
# The rows stopped 2 µm from each macro, and flops placed in the strips of
# 4 µm left above the tables got their clock from buffers more than 100 µm
# away, so no row comes within a halo of a macro here.
PNR_ROWS_HALO_psb_fq       = 6 6

# The whole flash queue, flat, at the small build's parameters, since the
# large build's psb_fq is not routed (doc/layout.rst).
PNR_MODULE_psb_fq_small = psb_fq
PNR_PARAMS_psb_fq_small = CHANNELS 8 DIES 4 LANES 1 DECODERS 1 MAX_PAGES 768 ENTRIES 2048
# After the flow's repair in global routing (5,091 hold buffers, at the unit
# clock of clock tree synthesis), detailed placement moved cells by 60,289 µm
# in all and its incremental route ran for more than 30 minutes.
PNR_GRT_REROUTE_psb_fq_small = 1
# Its second run missed BC hold by 1.4 ps at its own routed tree, inside the
# block, from u_place.job_r[268] to the write data of an in-flight table
# register file, a path that repair had left at least 20 ps above zero on
# global routing parasitics. A margin of 40 ps in clock tree synthesis too,
# at the tree on placement parasitics, reached the buffer limit (RSZ-0060),
# so only the repair after global routing aims higher.
PNR_GRT_HOLD_MARGIN_psb_fq_small = 40
# On the walk across all dies the routed tree reached an in-flight table
# register file's clock pin 99 ps after the flop that writes its address, and
# BC hold missed by 48.9 ps. Clock tree synthesis clusters the macro clock
# pins in pairs within 20 µm, as in psb_fq. Clusters of one crashed it.
PNR_CTS_ARGS_psb_fq_small = -macro_clustering_size 2 -macro_clustering_max_diameter 20
# The macro placer put two in-flight table register files 5 µm apart at the
# die edge, and the leaf buffer of one of them landed in that gap more than
# 100 rows from a row, so detailed placement in clock tree synthesis failed
# (DPL-0036). Halos of 4 µm leave rows in such gaps. Halos of 6 µm, as in
# psb_fq, left the pool RAMs without a power grid (PDN-0233), and rows
# reaching to 1 µm of each macro left channels the grid could not repair
# (PDN-0179).
PNR_HALO_psb_fq_small = 4 4

# whole units
PNR_PARAMS_psb_resume = CHANNELS 16 DIES 4 DECODERS 2 MAX_PAGES 2304
PNR_PARAMS_psb_ckpt   = ENTRIES 8192 MAX_PAGES 2304
PNR_PARAMS_psb_regs   = CHANNELS 16 DIES 4 ENTRIES 8192 LANES 2 DECODERS 2
PNR_PARAMS_psb_rdma   = LANES 2 AXI_DATA_W 256 ENTRIES 8192
PNR_PARAMS_psb_seq    = ENTRIES 8192
PNR_PARAMS_psb_wcq    = ENTRIES 8192

# The first layout of psb_rdma, timed against 60 and 123 ps, stopped in
# clock tree synthesis with its tree at 157 to 252 ps at BC and 226 to
# 348 ps at WC, and its input flops missed hold against the early edge.
PNR_LATENCY_psb_rdma = 157 348 252

# The first layout of psb_resume, timed against 60 and 123 ps, routed with
# its tree at 126.5 to 186.6 ps at BC and 203.5 to 298.5 ps at WC.
PNR_LATENCY_psb_resume = 126 299 187
# Its tree on placement parasitics (253.6 to 349.3 ps at BC) is far later
# than its routed trees, and the flow's repair in global routing would aim
# at those figures, so the block repairs there at the updated figures only.
PNR_GRT_REROUTE_psb_resume = 1

# The first layout of psb_ckpt, timed against 60 and 123 ps, routed with its
# tree at 133.0 to 243.0 ps at BC and 213.5 to 375.1 ps at WC.
PNR_LATENCY_psb_ckpt = 133 376 243

# The first layout of psb_regs, timed against 60 and 123 ps, routed with its
# tree at 116 to 145 ps at BC and 203 to 251 ps at WC.
PNR_LATENCY_psb_regs = 116 251 145

# At 40% the die edge of psb_fq_die has fewer pin positions than its 2,976
# ports need.
PNR_UTIL_psb_fq_die = 30
# The routed design lost 21.2 ps of hold slack against the estimate at
# o_block[141], a flop-driven output, so repair aims higher here.
PNR_HOLD_MARGIN_psb_fq_die = 40
# Moved to its built tree (111 to 144 ps at BC), 1,712 of its outputs, most
# of them straight from flops, sit within 40 ps of hold, and repair reached
# the buffer limit (RSZ-0060) after 3,452 buffers. Repaired against the
# default figures it passes at its own routed tree.
PNR_TREE_UPDATE_psb_fq_die = 0
# The RAM macros of psb_wcq are 99% of its cell area. At 40% (a die of
# 424 µm) its detailed router grew past 11.1 GB, and at 55% the macro placer
# left no room between the RAMs for the hold buffers. The RAMs are placed by
# hand in two rows around a band for the logic, on 115,776 µm² of core (62%).
PNR_DIE_psb_wcq             = 0 0 298 412
PNR_CORE_psb_wcq            = 5 5 293 407
PNR_MACRO_PLACEMENT_psb_wcq = wcq_macros.tcl
