Synthesis and gate-level simulation
===================================

We synthesize the large build on ASAP7 and run the netlist in two
simulators, once against the reference model and once from an all-X start.
None of these runs is part of CI, because of their run time.

Synthesis
---------

``make synth`` takes the large build through the OpenROAD flow's synthesis
on ASAP7, from ``syn/config.mk`` and ``syn/constraint.sdc``, with the flow's
outputs under ``$(BUILD)/orfs``. It then times the netlist with OpenSTA at
the slow corner.

In that run (define ``PSB_FAKERAM``) every RAM wrapper above 4,096 bits is
built from tiles of the platform's fakeram and fakeregfile macros, and
smaller ones stay in flops. In a tiled wrapper, read data is valid in the
cycle after a read and is held from then until the cycle after the next
read, as in the flop model. Lint, elab and simulation never see the macros.
``make synth-models`` runs the tiled wrappers against behavioural models of
the macros (``syn/models``) in the wcq unit test at 8,192 entries and in
``large_dump``.

The figures below come from a ``make synth`` run on the current RTL, with
the journal tail, the ARM wait and the outputs gated in reset, which took
44 minutes (Yosys 25.4 minutes at a peak of 1.5 GB) beside a layout and
simulations. The RTL of read retry
gave 475,880 cells, 126 of them macros, and +343.0 ps on the same worst
path, the RTL of the resume walk across all dies 455,945 cells, 121 of them
macros, 162,540 µm² and +358.2 ps, and the release RTL 398,639 cells, 119
of them macros, and +358.2 ps.

======================== ======================== ==============================================
Figure                   Target                   Measured
======================== ======================== ==============================================
Whole large build        fits the flow, memories  471,872 cells, 126 of them macros, 167,947 µm²
                         in macros                of chip area in ``synth_stat.txt``
======================== ======================== ==============================================

The slacks are at the slow corner (WC, 0.63 V, 100 C) and 320 MHz, before
placement, and none may be negative. They come from an ideal clock and no
wire load, and leave out the paths from ``i_rst_n``, whose net has no buffer
tree before placement. The fakeram timing models have one corner, which the
slow corner uses as it is.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Worst path
     - Slack
     - From and to
   * - any path, also the worst input path
     - +360.7 ps
     - ``i_paddr[0]`` to ``u_regs.u_log`` ``dropped_r[6]``
   * - register to register
     - +1,030.9 ps
     - ``u_fq.u_place`` ``table_waddr[2]`` to ``u_fq.u_place.u_die``
       ``o_free_pages[10]``
   * - the power-good route, held to one period
     - +3,078.1 ps
     - ``i_pwr_good[1]`` to ``u_pwrmon.u_sync`` ``stage_r[1]``
   * - to an output
     - +1,100.2 ps
     - a ``u_fq.u_route`` flop to ``o_fw_tlast[8]``
   * - through the resume page reads
     - +1,890.9 ps
     - ``u_resume.u_fetch`` ``valid_r[41]`` to the write data of the
       ``u_resume.u_table`` manifest macro
   * - through the resume walk
     - +1,675.0 ps
     - ``u_resume.u_scan.u_walk`` ``die_state_r[0][76]`` to the walk's level
       RAM (``u_level``), which stays in flops
   * - through fq's read table
     - +1,129.3 ps
     - ``i_fr_tvalid[7]`` to ``u_fq.u_read`` ``full_tag_r[0]``
   * - through the repeat-dump chain of ckpt
     - +1,925.0 ps
     - ``u_ckpt.u_chain``
   * - through the repeat-dump chain of seq
     - +2,406.1 ps
     - ``u_seq.u_chain``
   * - through the tag stream
     - +1,947.1 ps
     - ``u_rdma``, from ``tag_half_r`` to the ``g_lane[1].u_bchenc``
       remainder

Netlist simulation
------------------

``make netlist-test`` and ``make netlist-xstart`` simulate the netlist that
``make synth`` writes, and run the synthesis first when it is missing or
older than the RTL. ``NETLIST=<file>`` points them at another netlist of
``psb_top_large``. Both read the platform's ASAP7 cell models and the macro
models of ``syn/models``.

Against the reference model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``netlist-test`` builds ``tb_psb_top`` with ``-DPSB_LARGE -DPSB_NETLIST`` in
Verilator and runs ``large_dump`` against the reference model.

The netlist keeps ``u_top.pwr_fault``, which the fence check and the host
model read, but it has no net for the mode, ``HEALTH_BUSY`` or the resume
fetch slots. With ``PSB_NETLIST`` the testbench leaves out those probes, the
three health assertions on them and the pass 2 watch of the resume tests,
and it refuses every test that reads them, so only ``large_dump`` runs. The
RTL build reads the same signals as before.

Verilator gets a two-state model of the one flop cell in the netlist
(``dv/gate/asap7_dffhqx4.v``), because the platform's UDP model of it
triples the generated C++.

Verilator's inlining takes time that grows with the square of the instance
count of each module, and the netlist holds 55,275 instances of its most
common cell (``XNOR2x2_ASAP7_75t_R``). A build of the netlist as written was
still in Verilator's front end after 59 minutes. So ``scripts/gate_cells.py``
writes a copy of the netlist under ``$(BUILD)/gate/cells`` in which every
module instantiates cells of its own (``XNOR2x2_ASAP7_75t_R_m7`` in module
7), with one copy of the two-state cell models for each, and the build reads
that copy. Only the cell names change. ``dv/gate/netlist.vlt`` keeps the
units out of Verilator's inlining, and ``GATE_JOBS`` (default 3) sets the
C++ compile jobs.

The target is that ``large_dump`` passes against the reference model. On
the netlist of the current RTL it passes: 375 entries were sealed 152,165
cycles after the line dropped, as the RTL does in ``top-large_dump``, and
the dump of 107 pages (94 data, 2 journal, 2 bitmap, 8 tag, none bad) and
the entry status are as the model predicts. The build took 5,936 s with two
C++ jobs beside a layout, a ``.ci/run`` and simulations, and the run 106 s.
The netlists of read retry, of the walk across all dies and of the release
RTL passed too, each sealed 152,181 cycles after the line dropped, as on its
RTL. A build of an older netlist took 1,260 s, of which Verilator took 405 s
and 7.5 GB (653 C++ files) and the C++ compile with three jobs the rest.

From an all-X start
~~~~~~~~~~~~~~~~~~~

``netlist-xstart`` runs ``dv/gate/tb_psb_xstart.sv`` in Icarus. Every flop
(the platform's UDP model) and every macro output starts at X, and nothing
is forced or initialized. The specification sets no minimum reset length,
so ``i_rst_n`` is held low over a single rising edge. For the next 500
cycles, with power good and every other input idle, the bench checks at
each falling edge that these outputs are known and at the levels of the
specification's clock and reset section. In the reset cycle, before the
first clock edge and with every flop still unknown, it checks that all of
them are low, as that section asks of every reset cycle.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Output
     - Level
   * - every valid, ``o_shed_req``, ``o_quiesce_req``, ``o_cap_load``,
       ``o_irq``
     - low
   * - ``o_adm_ready``, ``o_cmp_ready``, ``o_abn_ready``, ``o_fl_ready``
     - low, the entry sweep is still running
   * - ``o_axi_rready``
     - high
   * - ``o_pready``, ``o_pslverr``, ``o_prdata``
     - low, no transfer
   * - ``o_fc_sts_ready``, ``o_fr_tready``
     - known, the specification leaves the level open

A failure names the output and the first cycles in which it was wrong.

The target is every control output known and at its reset level from the
first cycle after reset. On the netlist of the ``make synth`` run above, all
18 checked outputs were low in the reset cycle before the first edge, and
known and at level in all 500 cycles after it. The compile took 62 s and
the run 98 s, beside a layout and simulations. The netlists of read retry
and of the walk across all dies passed the checks after reset, when the
bench did not yet check the reset cycle, and 8 of the outputs were then
unknown before the first edge. On the release netlist the compile took 38 s and the
run 44 s. An earlier build of this bench, run by hand with
``+reset_cycles=0``, failed with 16 outputs unknown in every cycle, so the
check does see a netlist that is not reset.
