Layout
======

We lay out the large build on ASAP7 with the stock OpenROAD flow, one block at
a time. A block is a unit of the subsystem or a large submodule of one. Its
ports face other units rather than the pins of the chip, so most of the method
is about how those ports are timed. A block passes when every net is routed,
the detailed router leaves no DRC violation, and no setup or hold slack is
negative at the slow (WC) or the fast (BC) corner at 320 MHz, with the unit
clock at the insertion delays of the block's own routed tree at each corner
(see `The unit clock`_). The results are the layout table in ``README.md``.

Running a layout ----------------

``make pnr`` takes every block of ``syn/blocks.mk`` through the flow, in the
order listed there, up to the routed design and its abstract, and then checks
all of them. A block that does not finish does not stop the ones after it.
``make pnr UNIT=psb_fq_die`` lays out one block, and ``make pnr-check`` runs
the check alone on what the work folder holds. The flow works in
``$(BUILD)/pnr`` on ``PNR_CORES`` cores (4 unless set).

Every block reads ``syn/config.mk`` and ``syn/constraint.sdc``, the same files
as ``make synth``. The block is synthesized alone and flat at its large-build
parameters (the flow's ``VERILOG_TOP_PARAMS``), with ``PSB_FAKERAM`` defined,
so the RAM wrappers keep the fakeram and fakeregfile macros of ``make synth``.
The row of a block in ``syn/blocks.mk`` can change the following settings,
each named with the module as suffix (``PNR_UTIL_psb_fq_die``).

.. list-table::
   :header-rows: 1

   * - Variable
     - Setting
     - Default
   * - ``PNR_PARAMS_<module>``
     - parameters at the large build, as a Tcl list of names and values
     - none, where the defaults of the module are the large build's
   * - ``PNR_UTIL_<module>``
     - starting core utilization (%), from which the core area is sized
     - 40, and 30 for a block placed in another as a macro
   * - ``PNR_DENSITY_<module>``
     - global placement density
     - the platform's, 0.60
   * - ``PNR_DIE_<module>``, ``PNR_CORE_<module>``
     - die and core area (x1 y1 x2 y2, µm) in place of the utilization
     - none
   * - ``PNR_MACROS_<module>``
     - blocks laid out earlier and placed in this one as macros
     - none
   * - ``PNR_LATENCY_<module>``
     - early and late source latency of the unit clock (ps), and optionally
       the late latency of the outputs' capture clock
     - 60 123
   * - ``PNR_HOLD_MARGIN_<module>``
     - hold slack that repair aims for (ps)
     - 20
   * - ``PNR_GRT_HOLD_MARGIN_<module>``
     - the same for the repair at the updated unit clock after global
       routing, the last before detailed routing (ps)
     - ``PNR_HOLD_MARGIN``
   * - ``PNR_HALO_<module>``
     - halo around each macro (x y, µm)
     - 2 2
   * - ``PNR_MACRO_PLACEMENT_<module>``
     - script in ``syn/`` that places the macros instead of the macro placer
     - none
   * - ``PNR_ROWS_HALO_<module>``
     - room without rows around each macro (x y, µm)
     - the platform's, 2 2
   * - ``PNR_CTS_ARGS_<module>``
     - options added to clock tree synthesis
     - none
   * - ``PNR_TREE_UPDATE_<module>``
     - 0 to keep the unit clock at ``PNR_LATENCY`` through every repair
     - 1, the unit clock moves to the built tree (see `The unit clock`_)
   * - ``PNR_GRT_REROUTE_<module>``
     - 1 to repair only at the updated unit clock after global routing and
       route the block again from the start (see `The unit clock`_)
     - 0, the flow repairs and routes incrementally, then the hook again

Partition
---------

A block past 40,000 cells may be laid out at reduced sizes or unit by unit.
The decoder and the flash queue are well past that, so each is laid out as its
large submodules first and then as the rest of the unit, which takes those
submodules as macros. Each macro comes from the abstract that its own run
wrote into the work folder (LEF, GDS and a timing library for each corner).
Synthesis of the parent blackboxes the macro blocks by name (the flow's
``SYNTH_BLACKBOXES``) and only timing reads their libraries, because the
instances in the RTL pass parameters that a library cell does not have.
``syn/macro_params.tcl`` then drops those parameters from the instances, since
the netlist reader of the layout tools does not take them and the macros are
built at the same values. Every block keeps its large-build sizes. The two
decoders are identical, and so are the two encoder lanes, so one of each is
laid out.

The decoder is laid out as four blocks: the syndromes (``psb_bchdec_syn``),
the Berlekamp-Massey block (``psb_bchdec_bm``), the Chien search with its 32
lanes (``psb_bchdec_chien``), and ``psb_bchdec`` itself, which holds the
chunk buffer, the output FIFO and the control and takes the other three as
macros. The flash queue is laid out as its completion tracking
(``psb_fq_done``), its die state (``psb_fq_die``) and ``psb_fq``, which
takes the first two as macros and holds the rest of placement
(``psb_fq_place``, flattened into it), the pool, routing and reads. One
encoder lane (``psb_bchenc``) contains its parity network (``psb_bch_enc``,
4,288 cells) and the CRC. The other units are laid out whole, and
``syn/blocks.mk`` lists each block after the blocks it contains.

A block that is placed in another as a macro is built for that. It takes the
platform's grid for a block (``BLOCK_grid_strategy.tcl``, a ring on M4 and M5
and supply pins on M5), and its signals route on M2 to M5 only, so its
abstract leaves M6 and above free. It starts at 30% utilization rather than
40%, because it has two routing layers fewer. The parent takes the grid of
``syn/pdn_blocks.tcl``: straps on M5 and M6, M6 straps dropping onto the M5
pins of the macro blocks, and M5 straps onto the M4 supply pins of the fakeram
macros. A block cannot be both, because a macro block has no layers left above
its own grid for the straps of blocks inside it. So ``psb_fq_place`` is not a
block of its own.

Constraints of a unit block
---------------------------

As at the top, every input is driven by a ``BUFx2_ASAP7_75t_R`` and every
output drives 4 fF. The port groups of the top do not apply to a block, so
the SDC sorts the ports of a block as follows.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - every input except ``i_clk``, ``i_rst_n`` and ``i_pwr_good*``
     - ``unit_clock``
     - 40% of the cycle (1,250 ps)
     - 30 ps
   * - every output
     - ``unit_capture_clock``
     - 40% of the cycle (1,250 ps)
     - -30 ps
   * - ``i_rst_n``
     - ``unit_clock``
     - 30% of the cycle (937.5 ps)
     - 30 ps
   * - ``i_pwr_good*`` (``psb_pwrmon``)
     - ``core_clock``, one period to the synchronizer's first flop with the
       clock tree left out, no hold check
     - 0
     - 0

Each end of a path between two units gets 40% of the cycle, which leaves a
fifth of the cycle for the wire between the blocks, as at the flash and host
ports of the top. The 30 ps at the inputs is a fast flop's clock-to-output,
and the -30 ps at the outputs stands for the hold time of the receiving flop
and the skew between the blocks. The reset keeps the budget that the top
gives the SoC's reset tree. The power-good lines go straight into the
synchronizer of ``psb_pwrmon``. The qualification latency has one cycle to
spare counted from its first flop, so the route from the pin to that flop
is held to one period (``set_max_delay -ignore_clock_latency``), and hold
is not checked on an asynchronous line. ``6_pnr_pwr_good_WC.rpt`` and
``6_pnr_pwr_good_BC.rpt`` in the block's reports give that path.

The unit clock
--------------

At the top, the flop on the other side of a unit port sits behind the same
balanced clock tree as the flops of the block. A port timed against the ideal
edge of ``core_clock`` would launch or capture a whole clock tree early. The
SDC therefore times the unit ports against a virtual clock, ``unit_clock``,
with the period of ``core_clock`` and a source latency that stands for that
tree. The early latency is an insertion delay at the fast corner and the late
one an insertion delay at the slow corner, so neither corner is timed against
a clock earlier or later than it can see. The latency is given as source
latency because the flow drops network latency on a virtual clock once it
propagates the clocks after clock tree synthesis.

The default figures are 60 and 123 ps, the insertion delays of the routed
``psb_bchdec_syn`` at the fast and slow corners. For example, an input that
loads a flop directly is launched at least 60 + 30 ps after the edge, and an
output must hold until 123 + 30 ps after it.

A block whose tree is much deeper than that passes input setup and output
hold optimistically against the defaults, and it pays for the early edge in
hold buffers on every flop loaded from an input. Each block is therefore
timed at its own tree, in three places.

* Up to clock tree synthesis, ``PNR_LATENCY_<module>`` in ``syn/blocks.mk``
  gives the earliest BC and the latest WC insertion delay measured in an
  earlier run of the block, and the comment above it names that run. A block
  without figures uses 60 and 123 ps. These figures are only an estimate.
* Once clock tree synthesis has built the tree, ``syn/cts_post.tcl`` (the
  step's ``POST_CTS_TCL`` hook) sets the unit clocks to the insertion delays
  of that tree on placement parasitics: the earliest BC figure as the early
  latency, the latest WC figure as the late one, and the latest BC figure as
  the outputs' late capture edge. Only then does it run the timing repair
  that the step would otherwise run itself (``SKIP_CTS_REPAIR_TIMING``). This
  is the usual update of the I/O latencies after clock tree synthesis, so
  that repair aims at the tree the run built rather than at the one an
  earlier run built.
* Placement parasitics overestimate the clock wires. In ``psb_resume`` they
  put the tree at 253.6 to 349.3 ps at BC, far deeper than any routed tree of
  that block, and repair aimed at that early edge leaves the flops loaded
  from inputs short of hold. So after global routing and its repair,
  ``syn/grt_post.tcl`` (``POST_GLOBAL_ROUTE_TCL``) sets the unit clocks once
  more, to the tree on global routing parasitics, repairs again, and writes
  the route guides anew. The SDC of that step carries these figures into
  detailed routing and the final report.
* With ``PNR_GRT_REROUTE_<module>`` set, the flow's own repair in global
  routing (``SKIP_INCREMENTAL_REPAIR``) is skipped, ``syn/grt_post.tcl``
  runs the design repair and the timing repair once, at the updated figures,
  and the block is routed again from the start instead of incrementally.
  In ``psb_fq_small`` the flow's repair, still at the figures of clock tree
  synthesis, took 5,091 hold buffers, detailed placement then moved cells by
  60,289 µm in all, and the incremental route that followed ran for more
  than 30 minutes where a whole route of the block takes 40 seconds.
* After the run, the report re-times the routed block at the insertion delays
  of its routed tree at each corner, and those slacks decide whether the
  block passes (see `Report and check`_). The slacks against the figures of
  the run are what repair aimed at. They stay in the table but do not decide.

Some rows of the table come from runs without these updates, and the block
histories below say which runs had them. ``psb_fq_die`` runs without them,
because repair toward its built tree asks for more hold buffers on its outputs
than the flow allows (see its history).

The outputs are captured on a copy of the unit clock, ``unit_capture_clock``,
with the same early latency. Its late latency is a third figure in
``PNR_LATENCY_<module>`` where one is given, the latest insertion delay at
the fast corner, and otherwise the late figure of ``unit_clock``. A
flop-driven output must hold until that late edge plus 30 ps, and hold
matters at the fast corner. With the slow corner's late figure there, every
output bit of a deep block would need a chain of hold buffers for about
100 ps that no flop at the top needs at that corner. That is how the second
run of ``psb_regs`` reached the buffer limit. Slow corner hold on the outputs
is still checked, by the re-timing at each corner's own figures.

.. list-table::
   :header-rows: 1

   * - Block
     - Early (ps)
     - Late (ps)
     - Output late (ps)
     - Measured in
   * - ``psb_bchdec_chien``
     - 143
     - 286
     - 181
     - its third layout, routed (143 to 181 ps at BC, 232 to 286 ps at WC)
   * - ``psb_rdma``
     - 157
     - 348
     - 252
     - its first layout, after clock tree synthesis (157 to 252 ps at BC,
       226 to 348 ps at WC)
   * - ``psb_regs``
     - 116
     - 251
     - 145
     - its first layout, routed (116 to 145 ps at BC, 203 to 251 ps at WC)
   * - ``psb_resume``
     - 126
     - 299
     - 187
     - its first layout, routed (126.5 to 186.6 ps at BC, 203.5 to 298.5 ps
       at WC)
   * - ``psb_ckpt``
     - 133
     - 376
     - 243
     - its first layout, routed (133.0 to 243.0 ps at BC, 213.5 to 375.1 ps
       at WC)
   * - every other block
     - 60
     - 123
     - 123
     - the routed ``psb_bchdec_syn``

Note that a path from an input straight to an output loses the spread
between the early figure and the late one of the other clock, because it is
launched on one and captured on the other.

The reset
~~~~~~~~~

The reset of a block is timed on the unit clock as well, with 30% of the
cycle and at least 30 ps. The SoC's reset synchronizer is a flop behind the
same balanced tree, so the reset launches one tree late and then crosses the
SoC's reset tree.

Timed against the ideal edge of ``core_clock``, as in the first two runs of
``psb_regs``, the reset made that block miss BC hold by 4.3 ps from
``i_rst_n`` to ``o_cmd_valid`` at its own latency. A path from the reset
through one gate to an output then had to hold until the late figure plus
30 ps, from an input that could change 30 ps after the ideal edge. On the unit
clock it loses only the spread between the figures, like any other path from
an input to an output. At the fast corner of the routed ``psb_regs`` (116 to
145 ps), that path needs at least 29 ps of delay where it needed 145 ps.

Hold margin
-----------

Hold repair aims 20 ps above zero (the flow's ``HOLD_SLACK_MARGIN``). Its
last pass, after global routing, works from estimated parasitics, and the
routed ``psb_bchdec_syn`` and ``psb_bchenc`` lost up to 16 ps of hold slack
at their outputs against that estimate. That margin is not always enough.
``psb_fq_die`` lost at least 21.2 ps at ``o_block[141]`` and
``psb_bchdec_chien`` 24.4 ps at ``o_res_mask[30]``, each at one flop-driven
output, so those two blocks aim 40 ps above zero
(``PNR_HOLD_MARGIN_<module>``). ``psb_fq_small`` lost at least 21.4 ps
inside the block, at the write data of a register file, but at 40 ps its
repair in clock tree synthesis reached the buffer limit, so it aims 40 ps
above zero only after global routing (``PNR_GRT_HOLD_MARGIN_<module>``).

Report and check
----------------

After the final report of the flow, ``syn/pnr_report.tcl`` writes
``6_pnr_signoff.rpt`` among the reports of the block. It holds the worst setup
and hold slack at each corner, the count of unrouted signal nets (nets of two
or more pins with no wire), the core area and the macro count. It then times
each corner once more with the unit clock at the insertion delay range of the
block's tree at that corner, which is what a balanced tree at the top gives,
and writes those four slacks as well. The worst of them is the "Own latency"
column of the table, and it is the slack that decides. The re-timing moves
both unit clocks, so it moves the reset and the outputs too.

``syn/pnr_check.py`` reads that report, the cell count of the block's
synthesis, the utilization from the final report, the last violation count of
the detailed router, and the run time and peak memory in the stage logs. It
prints one row per block and a last line with ``pnr: PASS`` or ``pnr: FAIL``
and the number of failing blocks, and it exits non-zero when any block fails.
A block fails on any of these:

* a missing report or log, or a figure missing from one,
* a line of the sign-off report that the check cannot read,
* a sign-off report older than a stage log before it, which means a stage was
  rerun after the report,
* an unrouted net or a router DRC violation,
* negative setup or hold slack at either corner at the block's own routed
  tree. The slacks against the unit clock of the run are printed, but they
  do not decide.

``make pnr`` fails until every block passes.

Figures in the table
--------------------

Slacks are in picoseconds, from the ``make pnr UNIT=<block>`` run of the block
and its check, with clocks propagated and parasitics from the routed design. A
block without figures has not finished a run. The layout cell count comes from
the block's flat synthesis in ``make pnr``. The utilization is the one that
the final report gives, after repair has added its buffers, rather than the
starting utilization that a block is sized from (``PNR_UTIL_<module>``).

The ``make synth`` cell and macro counts (macros included in the cells) come
from the ``make synth`` run of ``doc/gate_level.rst`` (398,639 cells and 119
macros in all). ``scripts/synth_cells.py`` adds up, from that run's
``synth_stat.txt``, the cells of every instance under a block's instance.
The decoder blocks are those of decoder 0 and the encoder lane is lane 0.
The two copies do not always map alike, for example the Berlekamp-Massey
block of decoder 1 came out at 27,016 cells against 22,333. That run
flattens the logic of the decoder itself and of ``psb_ckpt`` into
``psb_top``, so the rest of ``psb_bchdec`` shows only its chunk buffer (386
cells) and ``psb_ckpt`` only its submodules. The logic of the top level
(3,987 cells in that run, with those two) and the assembled top are not laid
out.

Every block of the table with figures was laid out with the current SDC, and
the blocks placed in ``psb_bchdec`` and ``psb_fq`` were laid out as macro
blocks. The "Own latency" figure is the re-timing at the block's own tree that
``syn/pnr_report.tcl`` does after the run.

Block by block
--------------

``psb_fence``, ``psb_pwrmon``, ``psb_seq`` and ``psb_bchenc`` pass with the
current SDC and give the figures of the table. For the first three the table
holds all that was recorded.

``psb_seq`` was laid out again on the RTL that holds an ARM for the pool
total and gates the shed and quiesce requests with the reset. It passes
with 6,195 cells and 2,038 µm² of core, +15.5 ps of BC hold at the figures
of the run and +23.9 ps at its own routed tree, in 27 minutes at a peak of
3.9 GB.

``psb_pwrmon`` was laid out again once the power-good lines had their
one-period bound. The route from each pin to the synchronizer's first flop
(input buffer and the flop's reset gate) takes 54.3 ps at WC, against
3,125 ps, and the block passes in 25 minutes at a peak of 3.8 GB.

psb_ckpt
~~~~~~~~

The checkpoint unit (40,956 cells with 26 RAM macros in its own synthesis)
had its first layout at the default figures, with the reset on the unit
clock. Clock tree synthesis found 2,446 endpoints short of hold and took
8,239 buffers, and global routing 58 more. The detailed router went from
21,466 violations after its first pass to none, and the run took 44 minutes
at a peak of 18.1 GB. Against the default figures every slack is positive
(+4.7 ps of WC setup from ``i_drain`` to ``o_persisted[13]``, +21.6 ps of BC
hold).

Its tree came out deep, at 133.0 to 243.0 ps at BC and 213.5 to 375.1 ps at
WC, and re-timed at those figures the block misses WC setup by 93.9 ps and BC
hold by 20.9 ps. The setup path runs from ``i_drain`` to ``o_persisted[13]``
with no flop between, so it loses the whole spread of the tree at WC on top of
both 40% budgets, and a second run at the block's own figures cannot repair
it. It takes a register on that output or on the input in the RTL.

In the RTL of the second layout the ``DUMP_`` outputs switch from the kept
results to the live ones on the registered flag alone, one cycle into DRAIN,
so ``i_drain`` reaches no output. The interface allows that cycle, because
those registers may change anywhere in DRAIN, JOURNAL or SEAL. The second
layout, on that RTL and at the block's own figures (133, 376 and 243 ps in
``syn/blocks.mk``), routed with no violation left (40,764 cells, 31,573 µm² of
core, 42% at the end of the run, 94 minutes at a peak of 17.7 GB beside a
simulation). Setup passes at both corners (+64.3 ps at WC, +237.5 ps at BC)
and so does WC hold (+82.8 ps), but BC hold misses by 9.0 ps. The routed tree
came out at 154.1 to 229.4 ps at BC and 240.7 to 369.1 ps at WC, shallower at
its late end than the figures of the first run, and at that tree every slack
is positive (+4.6 ps of BC hold), so the block passes. That run kept the unit
clock at its figures through repair, without the updates of `The unit clock`_.

The current RTL takes the journal tail whole, and laid out with the
settings of the second layout the block passes with 40,862 cells, 31,573 µm²
of core and 43% utilization, which gives the figures of the table. Clock
tree synthesis found 1,420 endpoints short of hold and took 5,380 buffers,
and global routing found 864 and took 4,524 more, with no setup violation.
The detailed router went from 22,270 violations after its first pass to
5,093, 4,309, 236, 7 and then none, in 110 minutes on six threads. The
routed tree came out at 143.0 to 234.8 ps at BC and 235.0 to 341.5 ps at
WC, inside the figures it was timed at, and every slack is positive in both
timings, the worst being +11.8 ps of BC hold, from ``u_job.o_record_crc[4]``
to a register file of the seal's CRC store (``u_seal.u_crc_odd``). The run took 175 minutes at a peak of 18.3 GB,
beside the ``psb_regs`` layout and a netlist build. An earlier run of the
same RTL, beside other layouts and CI with the machine in swap, was stopped
in detailed routing.

psb_resume
~~~~~~~~~~

Resume passes in its first layout, timed at the default figures with the reset
on the unit clock, with 15 RAM macros and 42% utilization at the end of the
run. Clock tree synthesis found 959 endpoints short of hold and took 3,970
buffers. The routed tree came out at 126.5 to 186.6 ps at BC and 203.5 to
298.5 ps at WC, and at those figures the worst slack is +7.4 ps of BC hold.
The run took 52 minutes at a peak of 15.5 GB. ``syn/blocks.mk`` gives these
figures, as 126, 299 and 187 ps, in ``PNR_LATENCY_psb_resume``.

That run was on the RTL before the pass 2 change in ``psb_resume_fetch`` (a
channel held by decoder until its read's status). The second run, on the
RTL with that change, at 126, 299 and 187 ps and without the unit clock
updates, routed with no violation left (35,653 cells, 29,963 µm² of core,
41% at the end of the run, 94 minutes at a
peak of 16.0 GB beside other runs). Every slack against those figures is
positive (+34.7 ps of BC hold), but its routed tree came out at 155.5 to
242.8 ps at BC and 247.8 to 338.1 ps at WC, and at that tree BC hold misses
by 21.1 ps. The endpoint was not looked up. The outputs are captured at
242.8 ps there against 187 ps in the run, which is the kind of miss the
updates in clock tree synthesis and global routing are for.

The third run, on the same RTL, has the unit clock moved to the built tree,
and global routing repairs only at the updated figures
(``PNR_GRT_REROUTE_psb_resume``). Clock tree synthesis built 253.6 to 349.3 ps
at BC and 363.1 to 477.5 ps at WC on placement parasitics, found 652 endpoints
short of hold and took 1,995 buffers, and global routing gave 197.8 to
332.9 ps and 303.9 to 438.1 ps, found 393 endpoints short of hold and took
1,372 more, with no setup violation and no routing overflow. The detailed
router went from 9,377 violations after its first pass to none in 21 minutes
on eight threads. This run gives the figures of the table: the block passes.
At its own routed tree (155.6 to 243.0 ps at BC, 247.9 to 338.1 ps at WC)
every slack is positive, the worst being +35.5 ps of BC hold. Against the
figures of global routing, whose spread at BC (135 ps) was wider than that of
the routed tree (87 ps), BC hold misses by 45.6 ps, which does not decide. The
run took 40 minutes in all at a peak of 17.0 GB.

The walk across all dies adds ``psb_resume_walk``, with its link RAM as a
seventeenth macro, and the block grows to 83,083 cells after synthesis. We
lay it out whole at its large-build parameters with the settings of the third
run above, which gives the figures of the table. Clock tree synthesis found
716 endpoints short of hold and took 3,166 hold buffers, with the 20 ps
margin not met everywhere, and global routing found 324 more and took 462,
with no overflow. The detailed router grew to 24.3 GB on six threads in its
first pass and was killed by the machine's memory limit, so the second run
went on from global routing on three threads with swap added to the machine.
It went from 23,254 violations after the first pass to 3,450, 2,007, 32 and
then none, in 2 hours 25 minutes at a peak of 24.2 GB. The block passes. At
its own routed tree (172.9 to 295.2 ps at BC, 273.5 to 424.0 ps at WC) every
slack is positive, the worst being +14.1 ps of BC hold. Against the figures
of global routing, WC setup has +8.3 ps and BC hold misses by 46.6 ps, which
does not decide.

Read retry adds ``psb_resume_seal`` and the walk's level RAM, and the block
grows to 94,124 cells after synthesis. We lay it out with the same settings,
on three threads with swap added to the machine. Clock tree synthesis found
1,131 endpoints short of hold and took 2,588 hold buffers, and global routing
took 8 more, with no overflow. Against the figures of global routing, WC
setup misses by 57.0 ps from ``i_rst_n`` to ``o_msg_ready[0]`` and BC hold
by 134.8 ps from ``i_stop`` to ``o_read_drop``, both paths from an input
straight to an output, which do not decide. The first run's detailed router
left 29,049 violations after its first pass at a peak of 22.5 GB, ran its
second pass in swap beside the tests of ``.ci/run``, and was stopped after
98 minutes.

The second run went on from that run's global routing. The level order had
since moved into ``psb_resume_pkg``, and the flow's synthesis of that RTL
gave the same netlist as the first run's, apart from the source line
attributes. The detailed router, beside a two-core ``.ci/run`` and test
builds, went from 29,049 violations after the first pass to 4,170, 3,104, 96,
6 and then none, in 2 hours 43 minutes at a peak of 22.9 GB. The block
passes, with 22 macros and 42% utilization on 66,278 µm² of core. At its own
routed tree (155.1 to 289.2 ps at BC, 228.2 to 462.6 ps at WC) every slack
is positive, the worst being +2.7 ps of BC hold. Against the figures of
global routing, WC setup has +26.4 ps and BC hold misses by 28.4 ps from
``u_scan.u_walk.first_block_r`` to ``die_block_r``, which does not decide.

psb_bchdec_syn
~~~~~~~~~~~~~~

Its routed tree gives the default figures of the unit clock, 60 ps at BC and
123 ps at WC. Laid out again with the current SDC, it passes with +7.6 ps of
BC hold, and its tree came out at 62.3 to 75.8 ps at BC and 110.1 to 129.4 ps
at WC (9 minutes, 2.9 GB). Hold repair takes 1,020 buffers in clock tree
synthesis and 11 after global routing, most of them on the syndrome outputs.
Those come straight from flops and must hold until the late unit clock.

As a macro block, starting at 30% and routing on M2 to M5, it passes with
+1.9 ps of BC hold and +51.8 ps at its own tree (11 minutes, 3.1 GB).

Its run with the unit clock updated in clock tree synthesis and after global
routing gives the figures of the table. The tree came out at 78.0 to 97.4 ps at
BC and 127.9 to 150.5 ps at WC on placement parasitics and at 71.8 to
85.3 ps and 122.0 to 140.4 ps on global routing parasitics. With the unit
clock at those figures, repair took 66 hold buffers in clock tree synthesis,
against 1,020 at the default figures, and 224 after global routing. The
block passes with +14.6 ps of BC hold against the figures of global routing
and +28.1 ps at its routed tree (60.3 to 71.8 ps at BC, 108.9 to 125.5 ps at
WC), in 24 minutes on two cores at a peak of 2.8 GB. Laid out again the same
way in the work folder of the decoder's parent run,
it gave the same slacks (8 minutes in all on four threads, 3.4 GB).

psb_bchenc
~~~~~~~~~~

Hold repair is where the unit ports cost most. The encoder lane captures the
page header (``i_job_hdr``) straight into ``hdr_r``.
Timed against the ideal clock edge, its 663 flops missed hold by up to
106.9 ps once the clock tree was in, which took hold repair past the flow's
buffer limit (RSZ-0060). With the unit clock it takes 1,224 hold buffers in
clock tree synthesis and 51 after global routing, most of them on ``hdr_r``
at the slow corner.

psb_bchdec_chien
~~~~~~~~~~~~~~~~

The Chien search has a much deeper clock tree than the default figures. Its
second and third layouts start at 35% utilization and a placement density of
0.45, because at 43% and the platform's density of 0.60 the placer left about
10% of its routing tiles over capacity by its own estimate (3% at 35%). As a
macro block it routes on two layers fewer and starts at 25% and 0.35. It is
timed at 143 and 286 ps, with its outputs captured at 181 ps, and a hold
margin of 40 ps, and with those settings it passes.

.. list-table::
   :header-rows: 1

   * - Layout
     - Readout
     - Starting utilization
     - Density
     - Unit clock (ps)
     - Outcome
   * - first
     - index and entry in one cycle
     - 43%
     - 0.60
     - 60 and 123
     - detailed router stopped after 50 minutes
   * - second
     - registered
     - 35%
     - 0.45
     - 141 and 265
     - killed in the detailed router at 13.6 GB
   * - third
     - registered
     - 35%
     - 0.45
     - 152 and 292
     - routed, BC hold -4.4 ps at ``o_res_mask[30]``
   * - fourth, as a macro block
     - registered
     - 25%
     - 0.35
     - 143 and 286, outputs at 181
     - passes
   * - fifth, as a macro block
     - registered
     - 25%
     - 0.35
     - moved to the built tree
     - passes

In the first layout the tree came out at 141 to 174 ps at BC and 225 to
265 ps at WC after global routing. Timed against 60 and 123 ps, the
``i_lam`` inputs took 2,069 hold buffers in clock tree synthesis. Global
routing ended without overflow, but the detailed router went from 10,800
violations after its first pass to about 7,000 in its second after 50
minutes at 14.0 GB, where the run was stopped. Its one setup miss after
global routing (-13.0 ps at WC on ``o_res_mask[40]``) ran from
``i_res_index``. Re-timed on that global route with 141 and 265 ps, the same
path missed WC setup by 74.0 ps and BC hold by 34.9 ps.

In the RTL of the first layout the readout passed its list index in the same
cycle that it read the entry, so the 32-to-1 entry mux ran from
``i_res_index`` straight to ``o_res_beat`` and ``o_res_mask``. The RTL of the
later layouts cuts that path. The readout passes the index it will hold in the
next cycle (``i_res_next_index``), and the block loads that entry, from the
bank it will read after a pop, into a register that feeds both outputs. The
ports of the decoder see the same values in the same cycles as before.

The second layout, on that RTL, was timed against 141 and 265 ps. Clock tree
synthesis took 960 hold buffers and global routing 311 more, and after global
routing every setup and hold slack was positive (WC setup +866.4 ps, BC hold
+19.8 ps at ``o_res_mask[31]``). On the larger die the tree came out at 152
to 193 ps at BC and 240 to 292 ps at WC after global routing. The detailed
router stood at 5,354 violations 90% of the way through its first pass when
the machine ran out of memory, and the kernel killed it at 13.6 GB.

The third layout, on the same RTL and settings, was timed against 152 and
292 ps. Its detailed router went from 8,454 violations after the first pass
to none in 64 minutes, and the whole run took 85 minutes at a peak of
14.5 GB. Every setup and hold slack is positive except BC hold, which misses
by 4.4 ps at ``o_res_mask[30]``. That output comes straight from a flop
through eight hold buffers and the output buffer, and at the fast corner it
must hold until 322 ps, the late unit clock plus 30 ps. The repair (1,068
hold buffers in clock tree synthesis and 297 after global routing) left every
endpoint at least 20.0 ps above zero on estimated parasitics, and the routed
wires took more than that margin back on this output.

Timed at the insertion delays of the routed tree (143 to 181 ps at BC and 232
to 286 ps at WC), every slack of the third layout is positive, the worst being
+30.9 ps of BC hold. Re-timed on the same routed design at 143 and 286 ps, the
two figures of ``PNR_LATENCY_psb_bchdec_chien``, every slack is positive, but
BC hold at ``o_res_mask[30]`` is only +1.6 ps.

The fourth layout is the block built as a macro, with the block grid, routing
on M2 to M5 only, the current SDC and the 40 ps hold margin. With the two
layers gone the detailed router needed far more effort: it went from 9,472
violations after its first pass to none after eight more, and the run took
89 minutes at a peak of 17.4 GB. Every slack is positive, the worst being
+10.4 ps of BC hold. Its tree came out at 148.3 to 186.7 ps at BC and 238.5 to
290.9 ps at WC, and at those figures the worst slack is +4.7 ps of BC hold.

The fifth layout is the macro block again with the unit clock moved to the
built tree, after clock tree synthesis and after global routing, and it
gives the figures of the table. Clock tree synthesis built 219.7 to
292.7 ps at BC and 321.5 to 401.6 ps at WC on placement parasitics, found
335 endpoints short of hold and took 913 buffers. Global routing gave 169.9
to 216.3 ps and 265.0 to 319.9 ps, and its repair took 385 more. The
detailed router needed 38 minutes, and the run passes with +38.9 ps of BC
hold, also at its own routed tree (144.9 to 183.6 ps at BC, 234.1 to
286.9 ps at WC), in 53 minutes at a peak of 18.1 GB beside another layout.

psb_bchdec_bm
~~~~~~~~~~~~~

The Berlekamp-Massey block passes at the default unit clock, although its
tree is deeper (96 to 123 ps at BC and 164 to 203 ps at WC, routed). The
60 ps early edge cost it 1,645 hold buffers in clock tree synthesis, most of
them on its input queue (``queue_r``). Its detailed router needs 98 minutes,
from 7,430 violations after the first pass to none, and the whole run takes
121 minutes at a peak of 10.1 GB. As a macro block, with the current SDC, it
passes with +20.7 ps of BC hold (+17.2 ps at its own tree), 137 minutes
including 23 minutes held before detailed routing, at 9.5 GB.

Laid out again as a macro block with the unit clock moved to the built tree,
it gives the figures of the table. Clock tree synthesis built 144.9 to
186.0 ps at BC and 221.5 to 270.1 ps at WC on placement parasitics and took
562 hold buffers, global routing gave 120.5 to 147.6 ps and 191.9 to
227.7 ps and took 322 more, and the detailed router needed 26 minutes on
five threads. The block passes with +23.2 ps of BC hold and +49.8 ps at its
own routed tree (97.7 to 118.2 ps at BC, 166.2 to 195.8 ps at WC), in 36
minutes at a peak of 10.2 GB beside another layout.

psb_bchdec
~~~~~~~~~~

The rest of the decoder is small (296 µm² of standard cells with 389 flops,
and the three chunk buffers as ``fakeregfile_128x64`` macros), and it takes
the syndrome, Berlekamp-Massey and Chien blocks as macros. At a starting
utilization of 40% the die is 307 µm on a side. In the first run the
floorplan, placement, clock tree synthesis and global routing went through,
global routing with no overflow and 2.5% of its resources used. The macro
placer put the three chunk buffers in a column at the left edge of the die,
with their pins facing a channel 4 µm wide (two halos) to the syndrome block.
The detailed router went from 4,055 violations after its first pass to 355
after its 25th, jumped back to 2,642 and stood at 685 when the run was stopped
after 4 hours and 11 minutes of detailed routing, at a peak of 9.9 GB. In its
report after the 25th pass, 2,397 of the 2,642 violations (end-of-line
keep-out, shorts and cut spacing on M2 to M5) lie in one square of 20 µm at
that corner, where the three buffers' lines meet the logic that reads them.

That run would have missed hold as well. Against the default unit clock,
clock tree synthesis found 452 endpoints short of hold, by up to 344.1 ps at
``u_syn/i_cw_short``, and left the worst at -243.4 ps after 90 buffers.
After global routing 12 were still short, the worst by 53.8 ps at
``u_syn/i_rst_n``, and repair there added no buffer. The short endpoints are
the inputs of the macro blocks.

The second run, with halos of 6 µm (``PNR_HALO_psb_bchdec``), stopped in
clock tree synthesis. It found 304 endpoints short of hold, by up to
376.6 ps, again at the inputs of ``u_syn``, and hold repair reached its
buffer limit (RSZ-0060) after 2,194 buffers with the worst at -268.8 ps.
The run took 4 minutes at a peak of 0.9 GB.

The timing models of the macro blocks are not the cause, because they ask for
only 17 to 28 ps of hold at these inputs. The cause is the depth of the
parent's own tree against the default unit clock. In the first run the clock
reached ``u_syn/i_clk`` at 418.3 ps at BC, after 238.5 ps on one wire from a
buffer that drove five macro clock pins across the die, while the flops of the
parent sat behind delay buffers at about 320 ps. An input launched at the
60 ps early edge then had to be held for more than 350 ps. Clock tree
synthesis on the placement of the second run, before repair, gives 238.6 to
436.2 ps at BC and 354.4 to 501.6 ps at WC, with the macro clock pins at the
late end, and ``syn/blocks.mk`` times the block at those figures (239, 502 and
436 ps).

In the later runs the macros are placed by hand (``syn/bchdec_macros.tcl``) on
a die of 298 by 232 µm, where the macro placer had used 307 by 307 µm. The
Chien and Berlekamp-Massey blocks stand at the top, turned so that their clock
pins meet across a channel of 25 µm, and the syndrome block and the three
chunk buffers stand below, 15.6 µm apart. Clock tree synthesis is asked to
cluster macro clock pins one at a time within 20 µm
(``PNR_CTS_ARGS_psb_bchdec``). With nine macro clock pins the tool built its
macro tree in one level either way, so that option changed nothing here.

This arrangement ran first as a trial, on abstracts that the three macro
blocks wrote after their clock tree synthesis (the flow's
``ABSTRACT_SOURCE`` set to ``4_cts``) rather than after routing. Their LEF
views match what routed runs give, because the pins are placed before clock
tree synthesis, but their timing models come from placement parasitics, and
the Chien block's own tree is 220 to 315 ps deep at BC in them, against 143
to 181 ps routed. The trial is therefore not a layout of the block.

The three macro blocks were then routed in one work folder from those clock
tree syntheses (``psb_bchdec_syn``, ``psb_bchdec_chien`` and
``psb_bchdec_bm`` above, all passing), and ``make pnr UNIT=psb_bchdec`` in
that folder laid out the block on their routed abstracts, with the same
floorplan. That run gives the figures of the table: the block passes.
Clock tree synthesis built 233.9 to 256.3 ps at BC and 364.8 to 421.4 ps at
WC on placement parasitics, found 78 endpoints short of hold and took 127
buffers, and global routing gave 212.8 to 238.2 ps and 330.0 to 382.9 ps
with no endpoint short of hold. The detailed router went from 1,258
violations after its first pass to none in 14 minutes. Every slack is
positive, the worst being +3.0 ps of BC hold against the figures of global
routing and +36.6 ps at its own routed tree (177.2 to 200.0 ps at BC, 270.1
to 338.2 ps at WC), on 63,825 µm² of core (58% with the macros), in 20
minutes at a peak of 11.2 GB beside another layout.

.. list-table::
   :header-rows: 1

   * - Trial on those abstracts
     - Macro placer, 307 by 307 µm
     - By hand, 298 by 232 µm
   * - Tree after clock tree synthesis, BC (ps)
     - 245.8 to 440.7
     - 246.3 to 276.8
   * - Tree after clock tree synthesis, WC (ps)
     - 351.9 to 504.4
     - 364.7 to 456.3
   * - Endpoints short of hold before repair
     - 239, worst -259.8 ps at ``u_syn/i_cw_short``
     - 87
   * - After hold repair in clock tree synthesis
     - -38.8 ps left
     - met, 152 buffers
   * - Tree after global routing, BC and WC (ps)
     - not run
     - 227.8 to 246.2, 329.9 to 418.0
   * - Routed
     - not run
     - 0 violations, every net routed
   * - WC setup, WC hold, BC setup, BC hold (ps)
     - not run
     - +231.7, +55.6, +393.1, +4.6
   * - At its own routed tree (ps)
     - not run
     - +29.6
   * - Run
     - 6 minutes to clock tree synthesis
     - 26 minutes, 10.3 GB

With the macro placer's arrangement, the clock reached ``u_syn/i_clk`` after
277.8 ps on one wire from one of the two buffers of the macro tree, each of
which drove four or five macro clock pins. By hand, the macro clock pins lie
within about 90 by 70 µm, and the spread at BC dropped from 195 to 30 ps.

psb_fq_done
~~~~~~~~~~~

The completion tracking passes. It takes 1,051 hold buffers in clock tree
synthesis, its detailed router goes from 9,838 violations after the first
pass to none, and the whole run takes 81 minutes at a peak of 7.2 GB. Laid
out again with the current SDC it passes with +9.4 ps of BC hold, its tree
at 94.6 to 110.3 ps at BC and 164.1 to 188.6 ps at WC (37 minutes on a
faster machine, 7.2 GB).

As a macro block (block grid, routing on M2 to M5, starting at 30%
utilization) it passes too: +16.5 ps of BC hold and +24.3 ps at its own tree.
The die grew from 6,920 to 9,213 µm², and the run took 56 minutes at a peak of
8.0 GB beside another layout.

Its run with the unit clock moved to the built tree gives the figures of
the table. Clock tree synthesis built 153.3 to 177.2 ps at BC and 231.9 to
260.1 ps at WC on placement parasitics, and global routing 126.3 to 143.2 ps
and 199.8 to 222.0 ps. The block passes with +22.3 ps of BC hold and
+47.7 ps at its own routed tree, in 39 minutes at a peak of 8.2 GB beside
another layout.

psb_fq_die
~~~~~~~~~~

The die state passes with a hold margin of 40 ps. It starts at 30%
utilization, because at 40% its 2,976 ports need more edge positions than the
die has (the flow asked for a perimeter of 285.7 µm against 281.6 µm). The run
of the table ends at 37%.

The first layout routed clean, but in that RTL ``o_fetch_valid`` was a compare
of ``position_r`` against the pool count that ``i_count`` supplies for the
slot being refilled, with no flop between the port and the output. Laid out
alone, that path got the rest of the cycle after both 40% budgets, and it
missed WC setup by 53.2 ps (29.6 ps at the block's own clock latency). The RTL
of the later layouts registers that compare when the refill picks the die, so
``o_fetch_valid`` comes from flops. A ``POOL_COUNT`` write in the cycle before
the look holds the look for one cycle (``i_count_write``, one more port).

The second layout, on that RTL, routed clean at a peak of 6.5 GB and met
setup at both corners (+197.4 ps at WC), but it missed BC hold by 1.2 ps at
``o_block[141]``. That output comes straight from a flop through its output
buffer. The repair after global routing left every endpoint at least 20.0 ps
above zero on estimated parasitics and added no buffer to this one, and the
routed design lost 21.2 ps or more on it. Timed at its routed tree (81 to
102 ps at BC), the block passed every check, the worst being +19.8 ps of BC
hold.

With the 40 ps margin and the same RTL and settings otherwise, the third
layout passes. The run took 23 minutes at a peak of 6.9 GB, and the worst
slack is +13.5 ps of BC hold (+33.1 ps at its own clock latency). The fourth,
with the current SDC, passes with +13.6 ps of BC hold, its tree at 81.5 to
102.7 ps at BC and 144.6 to 178.2 ps at WC (26 minutes, 6.5 GB). The fifth
is its run as a macro block, from the same 30% and routing on M2 to M5. It
passes with +12.0 ps of BC hold and +32.1 ps at its own tree (36 minutes,
6.7 GB).

With the unit clock moved to its built tree after clock tree synthesis
(110.9 to 143.5 ps at BC, 176.9 to 217.5 ps at WC), 1,712 endpoints were short
of the 40 ps hold margin, nearly all of them outputs that come straight from
flops. Repair gave most of them a buffer each and reached the buffer limit
(RSZ-0060) after 3,452 buffers, so the run stopped in clock tree synthesis.
The block therefore keeps the unit clock at its default figures through
repair (``PNR_TREE_UPDATE_psb_fq_die``), as in its fifth run, and is signed
off at its own routed tree like every block. Run that way again for the
abstract of ``psb_fq``, it gave the same figures as the fifth run (27
minutes, 6.8 GB).

psb_fq
~~~~~~

The flash queue is laid out with ``psb_fq_place`` flattened into it and the
completion and die tables as macros. Laid out alone on an earlier RTL,
placement's dispatch ran from ``i_chan_ok`` to ``o_prog_valid`` and
``o_route_valid`` with no flop in between, because ``psb_fq`` builds
``i_chan_ok`` from the command slots and route locks that ``o_prog_valid``
then takes. Placement therefore picks the die and makes its last check from a
copy of ``i_chan_ok`` registered one cycle earlier, so both outputs come from
flops.

A channel turns unusable only by taking a program or a read, and placement
sends one program and then settles for a cycle. The copy can therefore only
be stale if a read takes the channel in the cycle before a program, and
``psb_fq`` holds read commands back in that cycle (``o_prog_next``). A dump
and the resume reads run in different modes, so at the top level the hold
never delays a read.

The first runs of ``psb_fq_place`` with the two tables as macros stopped in
synthesis, because the library cell of a macro has no parameters and the
instances pass some, and then, with the two blocks blackboxed by name and the
parameters dropped (see `Partition`_), in the power grid of the floorplan
(PDN-0006, the M6 straps over ``u_die`` blocked by obstructions on M7). The
two tables had been laid out as stand-alone blocks, with straps and pins on M6
and routing up to M7. They are laid out as macro blocks instead (see
`Partition`_), which also rules out ``psb_fq_place`` as a block between them
and ``psb_fq``.

With that grid, the first run of ``psb_fq`` (44,767 cells, 16 macros) stopped
in the floorplan because the ring did not fit between core and die (PDN-0351,
0.66 µm short with the flow's 1 µm margin), so a parent has a margin of 2 µm.
The floorplan and its grid then passed, and the run stopped in clock tree
synthesis. The macro placer had lined up the register files of the in-flight
table along the bottom edge, 4 µm apart, and with halos of 2 µm no row runs
between them. Two leaf buffers for the clock pins of those macros were put
into the gaps, about 28 µm (more than 100 rows) from the nearest row, and
detailed placement cannot move a cell that far (DPL-0036). The later runs have
halos of 6 µm (``PNR_HALO_psb_fq``).

The third run, with those halos, got through placement and clock tree
synthesis. The tree has to reach macros on every side of a die 256 µm wide,
and before repair, on placement parasitics, it came out at 369.3 to 635.4 ps
at BC and 532.6 to 834.2 ps at WC, far deeper than the default figures.
Against the 60 ps early edge, 3,921 endpoints were short of hold, by up to
650.6 ps, so the run was stopped in hold repair.

The fourth run, timed at the block's own figures (369, 834 and 635 ps),
stopped in clock tree synthesis with the hold repair's buffer limit reached
(RSZ-0060). The spread of about 300 ps inside the block's own tree is more
than repair can make up on that die and with that macro arrangement.

The fifth and sixth runs take the macros out of the macro placer's hands
(``syn/fq_macros.tcl``) and put them on a die of 230 by 220 µm, with the two
tables at the top, the block pool and the in-flight table in one group at the
bottom, and the unit clock moved to the built tree after clock tree synthesis.
Up to that point the block is timed at the default figures, since those of the
third run described a tree that is no longer built. Clock tree synthesis
clusters macro clock pins in pairs within 20 µm (``PNR_CTS_ARGS_psb_fq``).
Asked for clusters of one, as in ``psb_bchdec``, the tool found no cluster at
all for the 26 macro clock pins and crashed (signal 11 while writing the clock
nets), so that run gave no result.

In the fifth run the macro clock pins lay within about 130 by 70 µm, but the
tree still came out at 330.7 to 611.4 ps at BC and 521.5 to 811.8 ps at WC.
Repair found 5,730 endpoints short of hold and reached the buffer limit
(RSZ-0060) after 12,227 buffers. A second clock tree synthesis on the same
placement showed where the late end came from. The rows stop only 2 µm from
a macro (the platform's ``MACRO_ROWS_HALO``), and flops had been placed in
the strip of 4 µm left above the completion table and in the channel beside
it. Their leaf buffers hung on a buffer of the fifth level 120 to 150 µm
away, below the table, and one of those leaf stages took 373 ps at BC, so
``u_place.held_r[19]`` got its clock at 705 ps against 349 ps for the
earliest flop.

The sixth run puts every macro one halo (6 µm) from the core edge, keeps the
rows a halo away from each macro (``PNR_ROWS_HALO_psb_fq``), and stands the
RAMs closer than two halos apart, so the only rows outside the main logic area
are in the channel of 28 µm between the tables, which opens onto it. Clock
tree synthesis then built 244.6 to 345.5 ps at BC and 374.5 to 505.5 ps at WC,
a spread of 101 ps against 281 ps, and hold repair met its margin with 9,172
buffers. Setup did not. 1,075 outputs missed it after repair, by up to
349.7 ps, all of them paths from ``i_rst_n``: ``o_fw_tdata`` (1,024 bits),
``o_fr_tready``, ``o_fw_tvalid``, ``o_fw_tlast``, ``o_lane_pg_ready`` and
``o_job_ready``. Every FIFO gates its valid and ready with the reset port, so
that no transfer is taken in reset, and in ``psb_fq`` that gate sits at the
start of long paths to the outputs. In ``psb_fq_route`` each lane's valid
selects which channel's ``o_fw_tdata`` carries its beat, and in
``psb_fq_read`` about fifteen levels of logic lie between the order FIFOs and
``o_fr_tready``. From an input that arrives 937.5 ps after the late unit clock
edge, to an output due 1,250 ps before the early one, those paths have about
680 ps, and they take more than 1 ns. These were faults of the RTL, not of the
layout. The data of a channel now follows the lane that owns its lock (a
register, see ``a_owner``) rather than the lane's valid, and ``psb_fq_read``
works from the fill levels of its FIFOs and gates ``o_fr_tready`` with the
reset at the port only. Both changes pass ``make test`` and are in the
seventh run.

The sixth run went on to global routing on the earlier RTL and stopped there
with congestion (GRT-0116) after 30 extra iterations: 61,078 overflows, most
of them on M6 (26,616) and M7 (18,659), the only layers that cross the macro
blocks. At placement, 12.3% of the routing tiles were already over capacity.
A die of 230 by 220 µm is too small for the wiring of this block over its
macros. The run took about 75 minutes to that point, 46 of them in global
routing.

The seventh run, on the RTL with the two changes, keeps the hand placement
on a die of 270 by 260 µm (39% at the start), with the flow's repair in
global routing skipped and a 40 ps margin for the repair after it, as in
``psb_fq_small``. Synthesis gave 45,306 cells. At placement 6.6 to 7.2% of
the routing tiles were over capacity, against 9.3 to 10.2% on the smaller
die. Repair before clock tree synthesis found no setup violation, and the
36 outputs that missed setup at the built tree were repaired to +0.4 ps, so
the paths from ``i_rst_n`` are gone. The larger die cost the tree, though.
It came out at 302.7 to 513.2 ps at BC and 456.1 to 702.0 ps at WC, a spread
of 210 ps. Hold repair found 4,781 endpoints short and stopped 21.0 ps short
at ``o_fw_tvalid[9]`` (RSZ-0064) after inserting 7,970 buffers, and detailed
placement could not place 12 of them (DPL-0036), so the run stopped in clock
tree synthesis after 18 minutes.

The eighth run tried a die between the two, 250 by 240 µm (46% at the start,
with the settings of the seventh run given on the command line). At
placement 8.2 to 8.4% of the routing tiles were over capacity. The tree came
out at 284.0 to 460.7 ps at BC and 432.8 to 641.6 ps at WC, a spread of
177 ps. Repair left setup 1.9 ps short at ``o_fw_tlast[9]`` (RSZ-0062) and
met the hold margin with 5,968 buffers, but detailed placement could not
place 6 of them (DPL-0036), so this run too stopped in clock tree synthesis.
``syn/blocks.mk`` keeps the seventh run's die.

The walk across all dies gives ``psb_fq_read`` a place per die, and
synthesis of ``psb_fq`` grows to 53,045 cells. The ninth run, on that RTL
with the settings of the seventh, got through clock tree synthesis with
every one of its 9,651 hold buffers placed. The tree came out at 302.5 to
489.4 ps at BC and 455.9 to 689.7 ps at WC, a spread of 187 ps. Two faults
remained. The read table answers ``o_rreq_ready`` from the place of the
request's die, a 64-way select on ``i_rreq``, so the path runs from an input
straight to an output. After repair it missed WC setup by 269.8 ps and hold
by 28.2 ps, and repair cannot add delay to such a path without losing
setup. Global routing did not converge either. At placement 6.1% of the
routing tiles were over capacity. In its extra iterations 4,092 to 5,481
tiles overflowed up to the 20th and 9,117 after the 25th (10,775 tracks in
all), nearly all of them within 100 µm of the die table in the top right
corner, whose pins lie on every side. The run was stopped there, in the 27th
of 30 iterations, after 82 minutes.

The tenth run stood the die table 24 µm in from the top and right edges of
the core, so that its pins on those sides had room to route. That change to
``syn/fq_macros.tcl`` is not kept. At placement 4.6% of the routing tiles
were over capacity, against 6.1%, but the tree came out deeper, at 324.3 to
559.0 ps at BC and 502.5 to 769.9 ps at WC. ``o_rreq_ready`` missed WC
setup by 385.1 ps after repair, and hold repair stopped with 6,055
endpoints found short and ``u_pool.win_wdata_r[10]`` still 290.3 ps short
(RSZ-0064). The run was stopped in global routing. Both runs on this RTL
therefore fail on the path from ``i_rreq`` to ``o_rreq_ready``, which takes
270 to 385 ps more than the port budgets leave it, and the large build's
``psb_fq`` stays unrouted. Registering the ready, or taking the request into
a register before its place is looked up, would take the path off the
ports, but that changes the read table's handshake and was not made. Whole
and flat at the small build's parameters, with 32 places instead of 64, the
same path meets its budget, by 7.6 ps against the figures of global routing
on the current RTL (see `psb_fq_small`_).

The large build's ``psb_fq`` is not routed (see the README's known issues),
and the flash queue is laid out whole and flat at the small build's parameters
(``psb_fq_small``: 8 channels, 4 dies, 1 lane, 1 decoder, 768 pages, 2,048
entries).

psb_fq_small
~~~~~~~~~~~~

The flash queue of the small build is laid out whole and flat, with its 2 pool
RAMs and 10 in-flight table register files placed by the macro placer, on a
die of 148 by 148 µm from a starting utilization of 40%. At 42,906 cells after
synthesis it is past 40,000 cells too, and the small build's parameters are
the reduced sizes that the rule of `Partition`_ allows. The first run was made
on the RTL with the reset paths of ``psb_fq_read`` and ``psb_fq_route``
changed. Clock tree synthesis built 255.9 to 319.5 ps at BC and 359.1 to
461.4 ps at WC, found no setup violation, and met the hold margin with 8,219
buffers. Global routing found 1,710 endpoints short of hold on its parasitics
and repair added 5,091 buffers with no setup violation. The run was stopped
after about 50 minutes in the incremental global routing that follows that
repair.

That repair aimed at the unit clock of clock tree synthesis, and detailed
placement then moved cells by 60,289 µm in all to fit the 5,091 buffers,
so the incremental route had nearly every net to route again. The second
run went on from the same clock tree synthesis with the flow's repair in
global routing skipped (``PNR_GRT_REROUTE_psb_fq_small``). On global routing
parasitics the tree came out at 194.7 to 255.6 ps at BC and 295.9 to
389.3 ps at WC, and at those figures repair found one endpoint short of the
margin and took one hold buffer. Routing the whole block again took 53
seconds and the global routing step 9 minutes. The detailed router went
from 12,023 violations after its first pass to none in 59 minutes on three
threads, at a peak of 16.3 GB.

The routed block (21,273 µm² of core, 45% at the end of the run) misses BC
hold by 1.4 ps at its own routed tree (155.0 to 211.6 ps at BC, 250.0 to
331.5 ps at WC), and the miss lies inside the block: from
``u_place.job_r[268]`` to the write data of an in-flight table register file,
whose library asks for 50 ps of hold, with the register file's clock 7.6 ps
later than the flop's. Repair had left that path at least 20 ps above zero on
global routing parasitics, and the routed wires took more than that back, as
at the outputs of ``psb_fq_die`` and ``psb_bchdec_chien``. Every other slack
at its own tree is positive (WC setup +437.3 ps, WC hold +81.1 ps, BC setup
+663.2 ps). Against the figures of global routing, BC hold misses by 30.4 ps
at ``o_lane_job_hdr[19]``, captured there at 255.6 ps against 211.6 ps on the
routed tree. The run took 82 minutes in all.

The third run aimed hold repair 40 ps above zero, as those two blocks do,
from clock tree synthesis on. There, at the tree on placement parasitics
(255.9 to 319.5 ps at BC), 3,687 endpoints were short of that margin, and
repair reached the buffer limit (RSZ-0060) after 9,371 buffers with
``u_read.hold_r[4]`` still 71.1 ps short. The fourth run keeps 20 ps in
clock tree synthesis and aims 40 ps above zero only in the repair at the
updated unit clock after global routing (``PNR_GRT_HOLD_MARGIN_psb_fq_small``),
the last one before detailed routing.

The fourth run gives the figures of the table: the block passes. Its clock
tree synthesis came out as that of the second run (the same figures and
8,219 hold buffers), and repair after global routing
found 1,098 endpoints short of the 40 ps margin and took 1,116 hold buffers,
with no setup violation and no routing overflow. The detailed router went
from 12,899 violations after its first pass to none in 29 minutes on seven
threads. At its own routed tree (152.5 to 198.7 ps at BC, 247.8 to
331.2 ps at WC) every slack is positive, the worst being +14.1 ps of BC
hold on the same kind of path, from ``u_place.job_r[275]`` to the write data
of an in-flight table register file. Against the figures of global routing,
BC hold misses by 23.6 ps at an output, which does not decide. The run took
59 minutes in all at a peak of 17.1 GB.

On the RTL of the walk across all dies the block grows to 46,583 cells, and
the fifth run, with the settings of the fourth, failed. Its routed tree came
out at 146.2 to 288.8 ps at BC, and at that tree BC hold misses by 48.9 ps
from ``u_place.table_waddr[2]`` to the write address of an in-flight table
register file, whose clock pin got the edge at 288.9 ps against 189.8 ps for
the flop's. Repair after global routing had met the 40 ps margin at the
tree of that step (191.7 to 259.1 ps at BC), with 727 buffers on 1,070
endpoints, so the routed tree lost the margin at the late end, where the
macro clock pins sat. Every other check at its own tree passed (WC setup
+55.0 ps, WC hold +82.6 ps, BC setup +274.6 ps). The run took 88 minutes at
a peak of 17.6 GB.

The later runs cluster the macro clock pins for clock tree synthesis, as in
``psb_fq`` (``PNR_CTS_ARGS_psb_fq_small``). Asked for clusters of one, the
tool crashed in clock tree synthesis (signal 11 while writing the clock
nets), so that run gave no result. With pairs within 20 µm, the seventh run
gives the figures of the table: the block passes. Its tree on placement
parasitics came out at 238.4 to 395.8 ps at BC and 342.1 to 530.2 ps at WC,
and at global routing at 187.8 to 273.4 ps and 282.9 to 405.3 ps, where
repair found 173 endpoints short of the 40 ps margin and took 139 buffers.
The detailed router went from 14,786 violations after its first pass to
none in 105 minutes on three threads. At its own routed tree (144.9 to
256.2 ps at BC, 232.5 to 361.3 ps at WC) every slack is positive, the worst
being +6.0 ps of BC hold. Against the figures of global routing, WC setup
misses by 16.7 ps from ``i_rreq[24]`` to ``o_rreq_ready``, which does not
decide. That path runs from an input straight to an output through the
read table's select of the request's die (see `psb_fq`_). The run took
144 minutes at a peak of 18.6 GB beside another layout.

The current RTL adds the settling of the pool total to ``psb_fq_pool`` and
gates the command valids and status readies with the reset. With the
settings of the seventh run, clock tree synthesis failed there: the macro
placer had put two in-flight table register files 5 µm apart at the die
edge, with no rows between them, and detailed placement could not place the
leaf buffer of one of them (DPL-0036). With halos of 6 µm the run reached
global routing, where ``o_pool_settled`` missed WC setup by 340 ps. The flag
then came from the configuration inputs through a compare in the same
cycle, a path from an input straight to an output, so the RTL now takes it
from the settling counter alone. On that RTL, halos of 6 µm left the pool
RAMs without a power grid (PDN-0233), and rows reaching to 1 µm of each
macro left channels that the grid could not repair (PDN-0179). Halos of
4 µm (``PNR_HALO_psb_fq_small``) leave rows between the macros.

With those halos and the rest as in the seventh run, clock tree synthesis
built 194.1 to 289.6 ps at BC and 290.8 to 413.6 ps at WC on placement
parasitics and met the hold margin with 10,853 buffers, and global routing
gave 159.5 to 230.7 ps and 258.5 to 346.9 ps, where repair found 1,034
endpoints short of the 40 ps margin and took 648 buffers, with no setup
violation. On four threads beside other work, the detailed router went
from 14,694 violations after its first pass to 2,124 after its second and
1,403 after its third in 103 minutes, and that run was stopped for lack of
time.

The run with the same settings on eight threads, beside one test build on
a single core, gives the figures of the table: the block passes at 48,009 cells.
Its clock tree and global routing came out exactly as above, and the
detailed router went from 14,694 violations through 2,124, 1,403, 37, 2 and
2 to none in 48 minutes. At its own routed tree (135.3 to 204.4 ps at BC,
229.1 to 315.7 ps at WC) every slack is positive, the worst being +33.1 ps
of BC hold from ``u_place.table_waddr[2]`` to the write address of an
in-flight table register file, the path that failed the fifth run. Against
the figures of global routing the worst slacks are +7.6 ps of WC setup from
``i_rreq[32]`` to ``o_rreq_ready`` and +9.1 ps of BC hold at an output. The
run took 90 minutes in all at a peak of 19.5 GB.

psb_regs
~~~~~~~~

The register block routes clean at the default unit clock, but its tree is
deeper (116 to 145 ps at BC and 203 to 251 ps at WC, routed), and timed at
those figures it misses BC hold by 4.3 ps from ``i_rst_n`` to
``o_cmd_valid``. The block gates four of its outputs (``o_cmd_valid``,
``o_pready``, ``o_pool_win_valid`` and ``o_scan_win_valid``) with the reset
port, so that none of them is asserted while the block is in reset. That
makes a path from an input straight to an output. With the reset on the ideal
edge, it had to hold until the late unit clock plus 30 ps from an input that
may change 30 ps after the edge, and hold repair had bought only the 123 ps of
the default figures.

Laid out again against its routed figures, 116 and 251 ps, the block stopped
in clock tree synthesis. Every output that comes from a flop then has to hold
until 281 ps at the fast corner, where those flops launch at 116 to 145 ps,
and hold repair reached the flow's buffer limit (RSZ-0060) after 3,967
buffers. Both runs had the reset on the ideal edge.

The third layout, with the reset on the unit clock and the outputs captured
at the fast corner's latest figure (116, 251 and 145 ps), passes. Clock tree
synthesis found 531 endpoints short of hold and took 598 buffers, against
3,967 and the buffer limit in the second run. The routed tree came out at
114.9 to 143.4 ps at BC and 200.1 to 249.7 ps at WC, so the figures still
hold, and the worst slack is +7.0 ps of BC hold in both timings. The run
took 36 minutes at a peak of 8.1 GB.

Read retry adds the retry count, the eight offsets and the two resume
counters, and the block grows to 22,189 cells in ``make synth``. Laid out
with the settings of the third run, it passes at the first attempt with
19,037 cells, 7,948 µm² of core and 44% utilization, which gives the figures
of the table. Clock tree synthesis took 398 hold buffers. The routed tree
came out at 115.1 to 139.7 ps at BC and 197.8 to 234.9 ps at WC, inside the
figures it was timed at, and at that tree every slack is positive, the worst
being +25.5 ps of BC hold. The run took 77 minutes at a peak of 7.3 GB,
beside the ``psb_resume`` layout, ``make synth`` and the tests.

The current RTL also gates ``o_irq``, PRDATA and PSLVERR with the reset
port, which adds three more paths from an input straight to an output. Laid
out with the same settings, the block passes with 18,990 cells, 7,948 µm² of
core and 45% utilization, which gives the figures of the table. Clock tree
synthesis found 672 endpoints short of hold and took 699 buffers, and
global routing found 1,014 and took 1,707 more. The detailed router went
from 6,752 violations after its first pass to 1,001, 729, 4 and then none.
The routed tree came out at 119.5 to 150.4 ps at BC and 199.6 to 249.8 ps
at WC, and at that tree every slack is positive, the worst being +14.8 ps of
BC hold. The run took 130 minutes on two threads at a peak of 7.2 GB, beside
the ``psb_ckpt`` layout and a netlist build.

psb_rdma
~~~~~~~~

The read engine stopped in clock tree synthesis in its first layout, timed
against 60 and 123 ps. Before repair, 2,363 endpoints missed hold by up to
223.4 ps, the worst of them at flops loaded from the inputs through little
logic (the ``ring_limit_r`` of each lane from ``i_cfg``, ``tag_pending_r``
and the tag FIFO). Its clock tree, with 3,674 register sinks and 20 RAM
macros, came out at 157 to 252 ps at BC and 226 to 348 ps at WC, which puts
those flops far behind the 60 ps early edge. Hold repair reached the flow's
buffer limit (RSZ-0060) after 5,021 buffers with -168.4 ps still left.

The second layout was timed at the figures of the first (157 and 348 ps,
outputs captured at 252 ps), with the reset on the unit clock. Clock tree
synthesis found 1,458 endpoints short of hold and took 3,498 buffers, well
below the limit, and global routing 337 more. The block routes clean in 45
minutes at a peak of 10.9 GB, and every slack is positive except BC hold,
which misses by 20.2 ps at ``o_axi_arvalid``. This time the tree came out
shallower, at 104.0 to 165.6 ps at BC and 175.6 to 277.0 ps at WC. The
output comes from a flop clocked at 135.5 ps through three hold buffers and
the output buffer and must hold until 282 ps, and the routed wires took back
more than the 20 ps that repair left on estimated parasitics, as in
``psb_fq_die`` and ``psb_bchdec_chien``. Timed at its own routed tree, every
slack is positive, the worst being +22.2 ps of BC hold, so the block passes.
That run kept the unit clock at its figures through repair, without the
updates of `The unit clock`_.

The third layout, on the RTL that gates ``o_axi_arvalid`` with the reset,
ran at the same figures, with the unit clock updated. It routed with no
violation left (21,209 cells, 21,053 µm² of core, 43%) in 139 minutes at a
peak of 10.9 GB, beside another layout with the machine in swap. Every slack
is positive at the figures of the run (+17.9 ps of WC hold is the worst), and
at its own routed tree the worst is +25.3 ps of BC hold, so the block passes.

psb_wcq
~~~~~~~

The write-cache lists are nearly all RAM. The 36 macros take 70,549 of the
71,309 µm² of cell area, so at a starting utilization of 40% the die is 424 µm
on a side. Two runs at the macro placer's arrangements failed, and the later
runs place the RAMs by hand (``syn/wcq_macros.tcl``).

At 40% the clock tree came out 474 to 844 ps deep at WC and 311 to 683 ps at
BC after global routing, with the RAM clock pins at the late end. Setup and
hold were repaired after global routing (217 hold buffers), but the detailed
router grew to 11.1 GB in its second pass and was killed when the machine ran
out of memory.

Packed at 55% to shorten the router's grid, the block did worse. Its clock
tree after clock tree synthesis spread from 561 to 1,219 ps at WC (406 to
990 ps at BC), with both ends at RAM clock pins, and its flops got their
clock several hundred picoseconds after the early edge of the unit clock.
Hold repair in clock tree synthesis started at -665.8 ps and stopped at
-406.7 ps. After global routing, detailed placement could not fit 177 cells,
most of them hold buffers, between the macros, so the run stopped in global
routing.

The hand placement puts the 20 tall RAMs (``fakeram7_2048x39``, 20.33 by
166.6 µm) in two rows of ten with a band of 60 µm between them, where the 16
state RAMs (``fakeram_512x8``) and the logic sit. A fakeram has its pins on
its left edge, so the RAMs stand in pairs whose pin edges face a channel of
12 µm, and pairs meet back to back. The state RAMs are narrower than the
5.4 µm pitch of the M5 supply straps, and each one starts 5 µm into a strap
period so that a strap pair crosses its supply pins (in the first try of this
floorplan, three of them had no strap, PDN-0233). The core is 288 by 402 µm
(115,776 µm², 62%), against 178,138 µm² at 40%.

The first run with that floorplan, with the unit clock updated in clock tree
synthesis, was stopped after clock tree synthesis. The tree came out at
405.3 to 626.8 ps at BC and 610.5 to 802.6 ps at WC on placement parasitics,
with every RAM clock pin later than the flops (682 to 803 ps at WC). Clock
tree synthesis had clustered the RAM clock pins in fours over up to 333 µm,
with an average wire of 602 µm from the root to a RAM clock pin. Setup was
met, but repair left hold at -140.5 ps at ``o_fl_ready``, with 174 hold
buffers. That output comes from ``i_rst_n`` and ``i_flush_hold`` through
gates only (the readies drop with the reset input itself), so it must be
delayed by the whole spread of the tree at BC and still meet setup at WC.
These are the block's best figures.

The second run flipped the upper row, so that every RAM clock pin faced the
band, and had clock tree synthesis cluster the RAM clock pins in pairs of at
most 20 µm. The tree got worse, 456.3 to 869.7 ps at BC and 689.0 to
1,120.1 ps at WC, and ``o_fl_ready`` missed setup by 181.5 ps and hold by
359.5 ps after repair. Clock tree synthesis on the same placement with its
default clustering still gave 448.3 to 869.3 ps at BC, and the late end
was now a flop (``o_class_count[3]``) in a channel between the RAMs, so the
run was stopped in global routing. Keeping the logic out of the channels,
with placement blockages over the two rows or with no rows cut within 6 µm
of a RAM, made global placement diverge (GPL-0305) in both tries.

The block is not routed (see the README's known issues). The table gives the
figures of the first run with the hand placement, whose floorplan
``syn/blocks.mk`` keeps. What holds the block back is the deep and uneven tree
over a die of 300 by 400 µm, with the RAM clock pins on long wires.
