Measured results
================

Every figure here was printed by the make target named with it, on the fixed
seeds that target uses. Every top-level test runs on a fixed seed, which the
simulator gets as ``+verilator+seed+N``. The host, APB, DRAM and PMIC models,
each flash channel and the test process draw from random streams of their
own (``tb_random`` in ``dv/top/psb_tb_pkg.sv``), seeded from that number and
the stream's name. So the stimulus of a seed does not depend on the order in
which the simulator runs the models at a clock edge, which differs between
the RTL and netlist builds, nor on the random start values of
``+verilator+rand+reset+2``. ``make test`` prints the run time of each
top-level test.

Fault detection and fence
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 25 35 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Fault qualification latency
     - programmed window W plus at most 4 cycles
     - W + 2 after the first synchronizer flop, W = 1, 2, 5, 32, 200
     - ``top-fence_latency``
   * - Fence after the qualified fault
     - within 8 cycles
     - admission ready low from the cycle after the fault pulse
     - ``top-fence_latency``
   * - Glitch trains shorter than the window
     - no false trigger
     - 300 glitches each at W = 2, 8, 32 ignored, W + 4.5 qualified
     - ``top-glitch``

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 25 25 35 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Encoder lane page
     - 2,132 beats back to back
     - 2,132 cycles a page
     - ``test-bchenc``
   * - Decoder throughput
     - one chunk per 264 cycles
     - 264.0 cycles a chunk
     - ``test-bchdec``
   * - Decoder, GF(2^6) t = 2
     - every pattern of weight 0 to 2 matches galois
     - 33,088 codewords, all match
     - ``test-bchdec-gf6``
   * - Decoder accuracy at p = 1.3e-3
     - failures inside the 95% binomial interval [88, 127]
     - 113 of 2,000, no wrong data past BCH and CRC
     - ``test-bch-accuracy``
   * - wcq list operations
     - one every 4 cycles
     - one every 2.0 cycles mixed, 3.0 inserts only
     - ``test-wcq``

Dumps
-----

.. list-table::
   :header-rows: 1
   :widths: 25 25 35 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Energy rule, constant estimate
     - exactly floor((E - R) / e) entries dumped
     - 31 of 100, as the model predicts
     - ``top-energy``
   * - Small dump, 40 entries (16 pages)
     - none
     - sealed 42,318 cycles after the line dropped
     - ``top-smoke_dump``
   * - Large build, 375 entries, two lanes
     - completes
     - sealed 152,181 cycles after the line dropped
     - ``top-large_dump``

We also dump the large build under faults, with backpressure. In each of
the four tests below the dump, the seal, the entry status and the resume
must match the model, and they do.

========================== =====================================================
Make target                Measured
========================== =====================================================
``top-large_prog_fail``    16 program failures on 10 channels, 8 in flight at
                           once, and the page before the seal retargeted twice
``top-large_dram_errors``  poisoned slots read on lane 0 (9) and lane 1 (6)
``top-large_energy_cut``   energy cut at drain position 73 of 280, inside
                           class 1 (70 entries a class)
``top-large_reset_dump``   reset in DRAIN with both lanes reading, after which
                           the resume falls back
========================== =====================================================

Full-size dump
~~~~~~~~~~~~~~

``measure-dump`` dumps 8,192 entries and a 2 MiB journal tail over 16
channels x 4 dies at 5.12 GB/s, with a DRAM latency of 600. Each of the 64
flash dies is busy for the 2,132-beat transfer of a page and then for 66,000
cycles, plus up to 200 of jitter, counted from the page's last beat (or from
its command, if the data came first). A die takes its next command once the
status is accepted. The dies together take 64 pages of 17,056 bytes every
68,132 cycles or so, which is 16 bytes a cycle or 5.12 GB/s at 320 MHz.

The target is a seal within 2.6 million cycles of the qualified fault. The
dump was sealed after 2,499,114 cycles, with 2,189 pages (2,048 data, 128
journal, 4 bitmap, 8 tag), all matching the model. The figure comes from one
run of ``measure-dump`` (seed 33) on the release RTL, not from a CI run. The
target runs outside ``make test``, and the run took 132 s with the testbench
built without coverage.

Phase budgets
-------------

The first budget tests run out a budget in the middle of SHED, QUIESCE,
DRAIN, JOURNAL or SEAL on the small build, one test for each phase. The
seal, the entry status, the journal, the event log, the interrupt and the
resume must match the model, and every time-out must pulse in cycle B + 1 of
its phase, for a budget of B cycles.

========================== =====================================================
Make target                Measured
========================== =====================================================
``top-budget_shed``        SHED times out in cycle 301 of a budget of 300, with
                           the unacknowledged domains in the argument
``top-budget_quiesce``     QUIESCE times out in cycle 401 of a budget of 400,
                           with the unacknowledged domains in the argument
``top-budget_drain``       half the measured DRAIN (49,465 of 98,931 cycles)
                           dumps 114 of 200 entries, with a class cut at the
                           next one
``top-budget_journal``     half the measured JOURNAL (13,485 of 26,970 cycles)
                           issues 5 of 8 journal pages and then the bitmap and
                           tag pages (details below)
``top-budget_seal``        SEAL time-outs while waiting for pages and while the
                           seal programs leave a complete dump
========================== =====================================================

In ``top-budget_journal`` the seal marks the journal truncated, and
``JOURNAL_TIMEOUT`` and ``JOURNAL_TRUNC`` carry the same timestamp and the
first bitmap page's sequence number. A JOURNAL budget of 23,599 cycles runs
out in the tag pages and leaves the journal complete with no
``JOURNAL_TRUNC``.

On the large build, ``top-large_budget_drain`` makes the same checks with
both lanes reading at the expiry. Half the measured DRAIN (a budget of
57,848 cycles, time-out logged in cycle 57,849 of the phase) dumps 210 of
400 entries, and both lanes have reads outstanding at the time-out.

Budgets at the edges
~~~~~~~~~~~~~~~~~~~~

``top-budget_edges`` and ``top-budget_return`` set budgets at the cycle a
phase ends anyway, and let power return at an expiry. The specification
fixes the outcomes, and the model predicts them.

SHED ends on its own after 42 cycles and QUIESCE's acknowledgment comes 51
cycles in. SHED budgets of 41 and more and QUIESCE budgets of 51 and more
log no time-out, while 40 and 50 time out in cycles 41 and 51. DRAIN (8,633
cycles) and JOURNAL (25,623 cycles) log no time-out with a budget one cycle
short. Two cycles short, they time out in their last cycle with nothing
skipped and the journal complete. A return in the last SHED cycle aborts to
ARMED with the time-out logged in ARMED. A return in the cycle of the DRAIN
expiry is only logged, and 74 of 120 entries are sealed.

Repeat dumps and early journal budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top-budget_repeat_drain`` and ``top-budget_journal_early`` run budgets out
in a repeat dump or before the first journal page, on the small build, with
outcomes that the specification fixes and the model predicts. A repeat dump
whose walk is held inside its own entries past a DRAIN budget of 200,000
cycles times out in cycle 200,001 and skips 6 of its 32 own entries. The 32
inherited entries walked after the time-out keep their codes. After a budget
cut of G at 4,000 cycles, G + 1 dumps 26 of its 50 own entries and times out
in cycle 4,001. JOURNAL budgets of 1 and 2 cycles time out in cycles 2 and 3
before any journal page, with ``JOURNAL_TRUNC`` at the same stamp and the
journal marked truncated in the seal.

Journal reads
~~~~~~~~~~~~~

Three tests let a JOURNAL budget run out while a journal page is read from
DRAM, or in the cycle a journal page would be issued. The seal, the journal
truncation mark, the event log and the resume must be as the model predicts.

================================= ==============================================
Make target                       Measured
================================= ==============================================
``top-budget_journal_read``       on the small build the budget expires with 2
                                  reads of journal page 4 outstanding and 8 of
                                  its 16 bursts requested, and the seal holds 9
                                  of 16 journal pages, marked truncated
``top-large_budget_journal_read`` on the large build pages 5 and 6 each have 3
                                  reads outstanding and the seal holds 10 of 24
``top-budget_journal_issue``      budgets one cycle apart around the issue of
                                  journal page 10 (23,630 to 23,634) each match
                                  the model
================================= ==============================================

Every page in the seal was read whole, and no other journal page was read.

Generations and repeat dumps
----------------------------

``top-generation_wrap`` runs repeat dumps at the top of the generation range.
No generation may wrap, and the seal and the resume must match the model. A
chain from 0xFFFFFFFE takes one repeat dump at 0xFFFFFFFF (24 entries
persisted over two links) and logs ``REPEAT_REFUSED`` for the next fault in
SEALED and in IDLE. A first dump at 0xFFFFFFFF is sealed, its repeat dump is
refused, and ARM is then refused with ``BAD_CONFIG``.

``top-full_chain`` runs a repeat-dump chain to ``MAX_PAGES`` on the large
build. The first 117 data pages of G fail every program, G + 1 runs out of
sequence numbers at N = 2,303, and G + 2 starts at D = 2,164 with no data
page, so D + J + B + T + 1 = 2,304. The page table and the manifest must be
full, the resume as the model predicts, and the next repeat dump refused by
the room rule. G, G + 1 and G + 2 were sealed 2,865,121, 311,347 and 189,170
cycles after their line drops, with three links. After one more journal page
written in IDLE, the next fault logs ``REPEAT_REFUSED`` once and programs
nothing, and the ``DUMP_`` registers keep G + 2. Resume returns generation
302 with 2,304 pages in 9.6 million cycles. It matches the model's status,
counters and all 2,306 manifest words read, and reads all 8,188 persisted
entries back through the manifest.

Resume
------

Pass 2 on both decoders
~~~~~~~~~~~~~~~~~~~~~~~

``top-large_resume`` checks that pass 2 of the large build uses both
decoders at once, so it is faster than one decoder, which needs 16 x 263
cycles a full read. The test runs a first scan and a fall-back scan. The
fall-back's preloaded older generation sits in two blocks of 16 and 5 pages.

====================== ================================= =====================
Figure                 First scan                        Fall-back scan
====================== ================================= =====================
Full reads in pass 2   60                                64
Pass 2                 139,165 cycles                    191,374 cycles
One decoder            at least 252,480 (1.81 times as   at least 269,312
                       long)
Decoders               each took 30 page reads and had   busy 87.4% and 60.4%
                       one open 96.8% and 97.0% of the
                       pass
====================== ================================= =====================

In the first scan no free decoder waited more than 5 cycles for a page on a
free channel (the test fails past 64). The whole scan, 61 full reads, took
182,062 cycles, against 210,992 before both decoders took page reads on
their own.

Blocks of many pages
~~~~~~~~~~~~~~~~~~~~

``top-large_resume_deep_blocks`` resumes the large build over blocks of
many pages, with a channel model that has no idle cycles. The result must be
as the model predicts, and pass 2 must stay within the specification's
bound, which is 219,481 cycles for 43 trailer reads and 41 full reads with a
read time of 42 cycles. Pass 2 is counted at the ports, from the first pass 2
trailer command to ``RESUME_DONE``.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Layout of the dump of 42 pages
     - Pass 2
     - Decoders
   * - two blocks of 24 pages on two channels
     - 153,719 cycles
     - decoder 0 took 34 page reads and was busy 95.7% of the pass, decoder 1
       took 7 and 19.7%
   * - one block of 48 on one die
     - 182,120 cycles
     - all 41 page reads on decoder 0

The pages of one scan list entry sit on one die, which reads one page at a
time. With no buffer in front of a decoder, the channel moves a page only as
fast as that decoder takes it, so pass 2 over such a dump runs at about the
speed of one decoder. The walk reaches pages of other dies only as the eight
fetch slots are freed (case 37 of ``doc/design_review.rst``). The full-size
resume below shows the same limit.

Rules at the ports
~~~~~~~~~~~~~~~~~~

Five tests of the large build check the pass 2 rules at the ports (review
cases 55 to 58 and 60 of ``doc/design_review.rst``). Each pass 2 must stay
within its own bound, and the verdict, open read, decoder and trailer rules
must hold as the specification gives them.

==================================== =========================================
Make target                          Measured
==================================== =========================================
``top-large_fallback_bound``         a pass 2 that ends in a fall-back took
                                     64,499 cycles against its bound of
                                     145,444, and the fall-back's pass 46,787
                                     against 128,129
``top-large_slow_status``            with every read status held 2,000 cycles,
                                     see below
``top-large_resume_decoder_edges``   the decoder of a trailer read matches the
                                     page reads open three cycles before its
                                     command in every run, including the last
                                     cycle a read is open and the first after
                                     it closes
``top-large_resume_read_times``      with channels reading in 42, 242 and 642
                                     cycles, pass 2 took 141,224 cycles
                                     against 269,881 from the largest
``top-large_resume_lapse_die``       a trailer read on another die of the
                                     walk's channel waits behind a page picked
                                     in a lapse in 3 cases
==================================== =========================================

With every read status held 2,000 cycles, pass 1 commands each of 6 trailer
reads on a free die before the status of the read before it. The
fall-back's first seal copy is commanded while a page read waits 1,889
cycles for its status, and ``RESUME_DONE`` pulses 3 cycles after the last
status. Each of 36 page reads that follows another on its channel is
commanded after that read's status.

Full-size resume
~~~~~~~~~~~~~~~~

``measure-resume-fast`` and ``measure-resume-slc`` resume the full-size dump
of ``measure-dump`` after a power cut past its seal. The dump has 2,189
pages, and the resume makes 2,255 trailer reads in each pass and reads 2,188
pages in full in pass 2. The fast target uses a read time of 40 cycles, as
in ``measure-dump``, and the SLC target 8,000 cycles (25 µs at 320 MHz, near
an SLC page read). The result, the manifest and the counters must be as the
model predicts, and pass 2 must stay within the specification's bound. The
requirements set no resume time.

========================= ================================ ==================================
Figure                    Read time 40 cycles              Read time 8,000 cycles
========================= ================================ ==================================
Pass 1                    257,312 cycles                   18,207,112 cycles
Seal check                6,616 cycles                     14,576 cycles
Pass 2                    9,280,898 cycles (29.0 ms),      43,721,930 cycles, 0.930 of its
                          0.797 of its bound of            bound of 47,014,769
                          11,648,489
RESUME to ``RESUME_DONE`` 29.8 ms                          193.6 ms in all
Decoder 0                 2,083 page reads, busy 96.9%     2,158 page reads at 60.6% busy
Decoder 1                 105 page reads, busy 4.9%        30 page reads
========================= ================================ ==================================

At 40 cycles pass 2 takes 0.99 times one decoder's input time of 9,329,632
cycles, so it runs at the speed of one decoder. At 8,000 cycles the flash
reads set the pace. Both targets run outside ``make test``, on seed 33, and
were run on the release RTL with the testbench built without coverage.
``measure-resume-fast`` took 557 s and ``measure-resume-slc`` 2,728 s on a
loaded machine.

Power-cut trials
----------------

``power-cut`` runs dumps of up to seven pages over a preloaded generation
before, and cuts the power at a random cycle from the line drop to past the
seal. Two trials of five have program failures, and the trials also have
energy cuts and poisoned entries. In one trial of three a repeat dump is
started from SEALED or IDLE, after a first dump left incomplete by an energy
cut, a seal that failed four times, or a data or tag page that was never
placed.
Every page programmed before the cut is compared with the model, in trials
with program failures too. The target is a resume that agrees with the
model at 1,990 of 2,000 points.

All 2,000 of 2,000 agreed. The trials took 616 s in three simulator runs
(trials 0 to 665, 666 to 1,331 and 1,332 to 1,999 on seeds 40, 41 and 42),
as ``make power-cut`` runs them by default, with the testbench built without
coverage (``TOP_COVERAGE=0``). ``top-power_cut_short`` agrees at 50 of 50 in
``make test``.

Of the trials, 667 were repeat dumps (322 from SEALED, 345 from IDLE). Their
first dump was left incomplete by a failed seal in 216, by a page not placed
in 218, and otherwise by an energy cut. The setups counted 277 energy cuts
and 455 poisoned entries. Program failures hit the pages of these types in
this many trials:

========= ======== ======= ====== === ====
Page      Data     Journal Bitmap Tag Seal
========= ======== ======= ====== === ====
Trials    116      82      74     177 358
========= ======== ======= ====== === ====

In 2 of those trials a page was not placed before a seal that reached flash.

A cut can fall in more than one place, for example in one page's transfer
while another page programs. The cuts fell as follows. The count of the
repeat dumps lists no cut between pages.

=========================== ============== ============
Where the cut fell          Ordinary dumps Repeat dumps
=========================== ============== ============
Data page transfer          226            54
Journal page transfer       93             54
Bitmap page transfer        78             59
Tag page transfer           391            201
Seal page transfer          208            133
Data page program           49             11
Journal page program        14             9
Bitmap page program         22             17
Tag page program            85             41
Seal page program           49             36
With a retarget pending     103            63
Between seal copies         46             44
Between pages               2
Before the first page       20             9
After the seal              208            99
After a seal that failed    11             3
=========================== ============== ============

Health test and event log
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 25 35 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Health test estimate
     - within C / (x - 1) + 1 of the bank model's capacitance C for a droop
       of x codes
     - banks of 1,024, 700 and 2,000 read 1,024, 697 and 1,985, and an aged
       bank of 400 reads 399 and raises the alarm
     - ``top-health``
   * - Event log overflow
     - the newest entries are dropped and counted
     - 64 entries kept in the model's order, 7 dropped
     - ``top-log_cases``

CI time
-------

We time ``.ci/run`` from a clean clone with an empty HOME. The target is 90
minutes on two cores and 30 minutes on eight. Both runs below were on the
release RTL. The eight-core run had the machine to itself apart from one
simulation of ``measure-resume-slc``. The two-core run (``taskset -c 0,1``,
two jobs) shared the machine with a layout run and the other measurements on
the remaining six cores, and it was made on the testbench before the last
three ``order_cases`` dumps were added (about 10 s of simulation).

=============== ================= ===================
Stage           Two cores         Eight cores
=============== ================= ===================
lint and elab   39 s              25 s
test            2,347 s           1,060 s
coverage        2 s               3 s
formal          118 s             71 s
mutants         898 s             272 s
total           56 min 45 s       23 min 53 s
=============== ================= ===================

The totals include the tool checks and the galois install. The eight-core run
used 5,897 CPU seconds in its stages. Both runs gave lines 99.3%, 13 of 13
cover properties hit, and 26 mutants killed, 2 equivalent and 2 waived.
Branches were 98.3% on two cores and 98.4% on eight, where the added
``order_cases`` dumps reach two more branch arms. The figures of
``doc/coverage.rst`` come from the eight-core run and those of
``doc/mutants.rst`` from the two-core run.

Other results
-------------

The formal proofs (``make formal``) are given in ``doc/formal.rst``, the
synthesis and the netlist runs (``make synth``, ``netlist-test`` and
``netlist-xstart``) in ``doc/gate_level.rst``, and the layout
(``make pnr``) in ``doc/layout.rst``.
