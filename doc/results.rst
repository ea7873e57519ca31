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
     - sealed 42,454 cycles after the line dropped
     - ``top-smoke_dump``
   * - Large build, 375 entries, two lanes
     - completes
     - sealed 152,165 cycles after the line dropped
     - ``top-large_dump``

We also dump the large build under faults, with backpressure. In each of
the four tests below the dump, the seal, the entry status and the resume
must match the model, and they do.

========================== =====================================================
Make target                Measured
========================== =====================================================
``top-large_prog_fail``    16 program failures on 10 channels, 8 in flight at
                           once, and the page before the seal retargeted twice
``top-large_dram_errors``  poisoned slots read on lane 0 (7) and lane 1 (8)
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
dump was sealed after 2,499,194 cycles, with 2,189 pages (2,048 data, 128
journal, 4 bitmap, 8 tag), all matching the model. The figure comes from one
run of ``measure-dump`` (seed 33) on the current RTL, not from a CI run,
because the target runs outside ``make test``. The release RTL sealed the
same dump after 2,499,114 cycles, and its run took 132 s with the testbench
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
``top-budget_drain``       half the measured DRAIN (49,417 of 98,834 cycles)
                           dumps 110 of 200 entries, with a class cut at the
                           next one
``top-budget_journal``     half the measured JOURNAL (13,491 of 26,983 cycles)
                           issues 5 of 8 journal pages and then the bitmap and
                           tag pages (details below)
``top-budget_seal``        SEAL time-outs while waiting for pages and while the
                           seal programs leave a complete dump
========================== =====================================================

In ``top-budget_journal`` the seal marks the journal truncated, and
``JOURNAL_TIMEOUT`` and ``JOURNAL_TRUNC`` carry the same timestamp and the
first bitmap page's sequence number. A JOURNAL budget of 23,611 cycles runs
out in the tag pages and leaves the journal complete with no
``JOURNAL_TRUNC``.

On the large build, ``top-large_budget_drain`` makes the same checks with
both lanes reading at the expiry. Half the measured DRAIN (a budget of
57,969 cycles, time-out logged in cycle 57,970 of the phase) dumps 214 of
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
expiry is only logged, and 71 of 120 entries are sealed.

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
``top-large_budget_journal_read`` on the large build pages 5 and 6 each have 2
                                  reads outstanding and the seal holds 12 of 24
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
the room rule. G, G + 1 and G + 2 were sealed 2,865,425, 311,667 and 188,962
cycles after their line drops, with three links. After one more journal page
written in IDLE, the next fault logs ``REPEAT_REFUSED`` once and programs
nothing, and the ``DUMP_`` registers keep G + 2. Resume returns generation
302 with 2,304 pages in 4,786,882 cycles on the walk across all dies (9.6
million on the release RTL). It matches the model's status,
counters and all 2,306 manifest words read, and reads all 8,188 persisted
entries back through the manifest.

Resume
------

Walk across all dies
~~~~~~~~~~~~~~~~~~~~

Resume walks the scan list entries of every die at once, one read per die
between command and status. The tests below record every read at the channel
ports and check each die's reads against the model's walk, the seal copies
one at a time, every status in by ``RESUME_DONE``, and the result registers
and manifest against the model. Every test of the table passes in ``make
test``.

=============================== ==============================================
Make target                     Measured
=============================== ==============================================
``top-large_walk_parallel``     all 64 dies with a read between command and
                                status in one cycle of pass 1, at a read time
                                of 2,000 cycles. Pass 1 made 204 trailer reads
                                in 8,599 cycles
``top-small_walk_parallel``     all 32 dies of the small build at once, 88
                                trailer reads in pass 1
``top-large_walk_order``        two blocks on every die, listed die by die and
                                then shuffled. Both give the model's reads on
                                every die, and pass 2 took 302,675 and 303,867
                                cycles
``top-large_stop_at_take``      a fault swept over 20 cycles at the start of
                                the scan, 2 of them in a cycle in which a
                                channel took one read while another die of the
                                channel had one waiting. Every stop left no
                                read behind, and every RESUME after it matched
                                the model
``top-large_copy_orders``       two passing copies of one page whose last
                                beats came lower copy first in 6 runs and
                                higher copy first in 3, the closest 34 cycles
                                apart. The manifest held the lower copy every
                                time
``top-large_copy_adjacent``     the same two copies with their last beats one
                                cycle apart, each copy first once. The lower
                                copy came 1 cycle first with channel 0 at 619
                                cycles and channel 12 at 600, and 1 cycle
                                second with channel 0 at 617 and channel 12
                                at 597, in 25 RESUMEs
``top-large_slots_throttled``   with the decoders' input throttled, all 64
                                dies with a wanted page had a full read open
                                at once, and with statuses held 2,000 cycles
                                the result is the model's
``top-large_fallback_inflight`` the fall-back's first seal copy is commanded
                                in cycle 327,952, after the last beat of the
                                failed pass 2 in 327,182
``top-large_listed_twice``      a block listed twice, and a seal listed twice
                                among failing copies. The seal check read 4
                                different pages
``top-large_walk_bound``        at a read time of 40 cycles pass 1 took 6,914
                                cycles against its bound of 13,915 and pass 2
                                578,415 against 679,757. At 8,000 cycles they
                                took 48,746 against 61,675 and 601,975
                                against 767,317
=============================== ==============================================

Pass 2 on both decoders
~~~~~~~~~~~~~~~~~~~~~~~

``top-large_resume`` fails if pass 2 takes as long as one decoder alone
would, at 16 x 263 cycles a full read. In its first scan pass 2 read 76 pages
in full in 171,668 cycles at the ports, where one decoder's input alone needs
319,808 (1.86 times as long). The pass 2 of its fall-back scan read 20 pages
in 76,725 cycles against 84,160 for one decoder.

Blocks of many pages
~~~~~~~~~~~~~~~~~~~~

``top-large_resume_deep_blocks`` resumes a dump of 42 pages held in a few
large blocks, with a channel model that has no idle cycles. The result must
be as the model predicts, and pass 2 must stay within the specification's
bound, counted at the ports.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Layout of the dump of 42 pages
     - Pass 2
     - Bound
   * - two blocks of 24 pages on two channels
     - 109,133 cycles
     - 331,551 cycles
   * - one block of 48 on one die
     - 186,728 cycles
     - 505,583 cycles

A die reads one page at a time, so a dump held by one die runs at that die's
pace. Spread over two dies, pass 2 took 109,133 cycles where the walk of
release 1.0 took 153,719.

Rules at the ports
~~~~~~~~~~~~~~~~~~

Five tests of the large build check the rules of review cases 55 to 58 and 60
of ``doc/design_review.rst`` at the ports.

==================================== =========================================
Make target                          Measured
==================================== =========================================
``top-large_fallback_bound``         a pass 2 that ends in a fall-back took
                                     52,631 cycles against its bound of
                                     131,399, and the fall-back's pass 44,661
                                     against 122,871
``top-large_slow_status``            with every read status held 2,000 cycles,
                                     see below
``top-large_resume_decoder_edges``   a trailer read whose beats come beside a
                                     page's takes the decoder with nothing
                                     bound, at the start of a page (2 reads),
                                     at its end (3) and in the first cycle
                                     after the trailer read before it (6)
``top-large_resume_read_times``      with channels reading in 42, 242 and 642
                                     cycles, pass 2 took 105,472 cycles
                                     against 269,823 from the largest
``top-large_resume_lapse_die``       20 trailer reads of pass 2 waited behind
                                     a full read of another die of their
                                     channel, and pass 2 took 73,666 cycles
                                     against 137,839
==================================== =========================================

With every read status held 2,000 cycles, pass 1 commands 40 of its 47
trailer reads while a read of another die waits for its status. The
fall-back's first seal copy is commanded while two page reads wait for their
statuses, and ``RESUME_DONE`` pulses 4 cycles after the last status. Each of
40 full reads that another read of its die follows is followed only after
its status.

Full-size resume
~~~~~~~~~~~~~~~~

``measure-resume-fast`` and ``measure-resume-slc`` resume the full-size dump
of ``measure-dump`` after a power cut past its seal. The dump has 2,189
pages in 66 scan list entries listed die by die, and the resume makes 2,255
trailer reads in each pass and reads 2,188 pages in full in pass 2. The fast
target uses a read time of 40 cycles, as in ``measure-dump``, and the SLC
target 8,000 cycles (25 µs at 320 MHz, near an SLC page read). The result,
the manifest and the counters must be as the model predicts, every pass must
stay within its bound, and RESUME to ``RESUME_DONE`` must take at most
6,400,000 cycles (20 ms).

========================= ================================ ==================================
Figure                    Read time 40 cycles              Read time 8,000 cycles
========================= ================================ ==================================
Pass 1                    45,387 cycles, 0.522 of its      291,562 cycles, 0.781 of its
                          bound                            bound
Seal check                6,617 cycles                     14,577 cycles
Pass 2                    4,725,662 cycles, 0.858 of its   4,747,866 cycles, 0.782 of its
                          bound of 5,504,669                bound of 6,069,829
RESUME to ``RESUME_DONE`` 4,777,745 cycles (14.9 ms)       5,054,084 cycles (15.8 ms)
========================= ================================ ==================================

The 2,188 pages alone take 4,664,816 cycles of the two decoders' input, so at
both read times pass 2 runs at the speed of two decoders. Release 1.0 took
29.8 ms and 193.6 ms.

``measure-resume-order`` resumes the same dump at 8,000 cycles with its scan
list die by die, as above (5,054,084 cycles), and shuffled (5,056,273 cycles,
pass 1 291,878 and pass 2 4,749,739), each as the model predicts.
``measure-resume-small`` resumes the small build's full-size dump (2,048
entries, 647 pages in 34 entries of 64 pages) on its one decoder at 8,000
cycles. It took 3,005,093 cycles (9.4 ms), pass 1 178,531 and pass 2
2,813,480 against their bounds of 227,899 and 3,596,081.

The four targets run outside ``make test``, on seed 33, with the testbench
built without coverage. On a machine that ran a layout beside them,
``measure-resume-fast`` took 676 s, ``measure-resume-slc`` 560 s,
``measure-resume-order`` 1,062 s for its two runs and ``measure-resume-small``
151 s.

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

All 2,000 of 2,000 agreed on the current RTL. The trials took 2,104 s in
three simulator runs (trials 0 to 665, 666 to 1,331 and 1,332 to 1,999 on
seeds 40, 41 and 42), as ``make power-cut`` runs them by default, with the
testbench of ``make test`` (built with coverage) and beside a layout and a
``.ci/run``. ``top-power_cut_short`` agrees at 50 of 50 in ``make test``.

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

In 1 of those trials a page was not placed before a seal that reached flash.

A cut can fall in more than one place, for example in one page's transfer
while another page programs. The cuts fell as follows.

=========================== ============== ============
Where the cut fell          Ordinary dumps Repeat dumps
=========================== ============== ============
Data page transfer          224            52
Journal page transfer       91             55
Bitmap page transfer        79             55
Tag page transfer           394            204
Seal page transfer          209            132
Data page program           50             12
Journal page program        18             7
Bitmap page program         21             18
Tag page program            83             37
Seal page program           51             32
With a retarget pending     103            63
Between pages               2              1
Between seal copies         47             44
Before the first page       20             12
After the seal              206            103
After a seal that failed    11             3
=========================== ============== ============

Read retry
----------

The flash channel model can give each page a drift. The page's trailer
codeword then decodes only at the offsets within a window around a centre,
and its chunks within the same window around a centre that may be shifted
from the trailer's. Each codeword of a read gets raw bit errors that depend
only on the address, the codeword, the commanded offset and a seed: at most
6 inside the window, and outside it at least 40, with 4 more for every unit
of offset further out. One offset therefore always returns the same data,
and the reference model, which reads the pages through the same function
and decodes them with its own decoder, knows every window. A page without a
drift reads as before at every offset.

An erased page with a drift is a program-disturbed one, whose errors are
zero bits. Centred on the default level, it has at most 6 zero bits there
and reads as erased, and well away from it it has more than 16 in its
trailer. Torn pages, and failed programs that leave the page erased, with a
damaged payload or as noise, read the same at every offset. A failed program
of the shifted kind leaves the whole page, with its window moved to a level
of the table.

The tests use retry tables that step by 8 units from -8 downwards and
windows of 12 units either side of the centre, which cover the neighbouring
levels, so a block whose pages spread by one level pays for a retry on its
first page only. Directed cases use windows of 2 units, which cover one
level.

``measure-resume-drift`` resumes the full-size dump at 8,000 cycles with a
retry count of 8 and every fourth scan list entry drifted to the last level
or the one before it, page by page. It must match the model, stay within the
pass bounds and take at most 6,400,000 cycles. ``power-cut-drift`` runs 300
power cuts (``POWER_CUT_DRIFT_TRIALS``) with a retry count of 4 and two
blocks in three drifted, of which 298 must agree with the model. Both run
outside ``make test``, and ``power-cut`` keeps retry off.

The retry tests of ``make test`` gave the following, each on its own seed
(101 to 116). Reads retried and recovered are the model's counts. The
design's ``RESUME_RETRIED`` and ``RESUME_RECOVERED`` matched them in every
RESUME with retry on, and the result, the manifest, its level words and
``RETRY_FAIL`` matched in every RESUME.

.. list-table::
   :header-rows: 1
   :widths: 34 30 14 22

   * - Case
     - Result
     - Retried, recovered
     - Make target
   * - Entry of review row 75, and level words kept after the table is
       rewritten
     - valid, 36 entries read back at their levels, 8 shifted
     - 10, 10
     - ``top-retry_levels``
   * - Drifted blocks, a block at the last level only, a trailer lost at
       every level
     - valid, page from its copy, ``RETRY_FAIL`` on the trailer
     - 6, 4
     - ``top-retry_trailer``
   * - Seal copy recovered in round 2, then lost
     - used at level 3, then a fall-back to the seal at level 1
     - 3, 3 and 5, 4
     - ``top-retry_seal``
   * - Page exhausting the table, with and without a duplicate
     - valid from the duplicate, then a fall-back
     - 3, 2 and 6, 4
     - ``top-retry_exhaust``
   * - Retry off
     - fall-back, one attempt per read
     - 0, 0
     - ``top-retry_off``
   * - Fault in the middle of a retry
     - no read commanded after the fault, stop ended 535 cycles after it
     - 8, 8 in the next RESUME
     - ``top-retry_stop``
   * - Fault while the seal check reads a copy again, RESUME at once after
       power returns
     - no read commanded after the stop, which ended 5,069 cycles after the
       fault; then valid with the seal at level 3
     - 2, 2 in the next RESUME
     - ``top-retry_seal_stop``
   * - Table and count written during RESUME, then retry off
     - every write refused, the scan kept its table
     - 3, 3 and 0, 0
     - ``top-retry_regs``
   * - Drifted blocks ending at a program-disturbed erased page
     - valid, each entry ended at its erased page
     - 3, 3
     - ``top-retry_disturbed_erased``
   * - Shifted failed programs of a data page and the seal
     - both retargets in the manifest at the default level
     - 2, 2
     - ``top-retry_failed_program``
   * - One drifted dump at read times of 40 and 3,000 cycles
     - 103 result words equal in the two runs
     - 11, 10
     - ``top-retry_read_times``
   * - Heavy drift on 64 dies with three noise pages each
     - valid, ``RESUME_DONE`` logged once, nothing dropped
     - 450, 66
     - ``top-retry_heavy``
   * - A torn page on each of 64 dies
     - fall-back, one ``RETRY_FAIL`` on the first entry's torn trailer
     - 128, 0
     - ``top-retry_torn_pages``
   * - A copy at the default level whose verdict comes before that of a
       lower copy decoded only at level 2
     - valid, the copy at the default level in the manifest
     - 1, 1
     - ``top-retry_default_kept``
   * - Two seal copies passing only at shifted levels, the lower of them
       in round 2
     - used at level 3 in place of the copy kept in round 1
     - 3, 3
     - ``top-retry_seal_replaced``
   * - Two dies with three blocks each, drifted to levels 2, 3 and 4
     - valid, pass 2 starting each later block at its level
     - 6, 6
     - ``top-retry_drifted_entries``

``measure-resume-drift`` drifted 17 of the 66 scan list entries and matched
the model. The undrifted figures are those of ``measure-resume-slc`` above,
measured on the RTL before read retry. On the RTL with read retry, with
retry off, ``measure-resume-slc`` gave 5,054,086 cycles and
``measure-resume-fast`` 4,777,747, each 2 cycles more than before, with the
same passes (pass 1 291,562 cycles at 8,000) and results as the model
predicts.

========================= ================================ ==================================
Figure                    Undrifted, 8,000 cycles          Quarter drifted, 8,000 cycles
========================= ================================ ==================================
Pass 1                    291,562 cycles                   407,489 cycles, 0.811 of its
                                                           bound of 502,455
Seal check                14,577 cycles                    14,874 cycles
Pass 2                    4,747,866 cycles                 4,798,498 cycles, 0.789 of its
                                                           bound of 6,079,139
RESUME to ``RESUME_DONE`` 5,054,084 cycles (15.8 ms)       5,220,940 cycles (16.3 ms)
Read commands             6,699                            6,873
Reads retried, recovered  no retry                         21, 21
========================= ================================ ==================================

The drift adds 174 read commands and 166,856 cycles, most of them in pass
1, where each drifted entry pays for its retries on its first pages. At the
ports 53 reads were commanded more than once. Besides the 21 counted, these
are the erased pages that end 16 of the drifted entries, read once in each
pass. Each fails at its entry's shifted level and is then erased at the
default level, so it counts in neither counter. 557 of the 2,191 level words
are above the default level. The run took 817 s with the testbench built
without coverage and other simulations beside it. Run again once ``psb_top``
gained the assertion of one read per die at the channel ports, on the
coverage build of ``.ci/run``, it gave the same 5,220,940 cycles in 689 s.

``power-cut-drift`` agrees with the model at 300 of 300 trials on the
current RTL, in three simulator runs (trials 0 to 99, 100 to 199 and 200 to
299 on seeds 140, 141 and 142). They took 771 s beside a layout, a
``.ci/run`` and a netlist build. ``power-cut`` with retry off is in
`Power-cut trials`_.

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
minutes on two cores and 30 minutes on eight. The mutation run goes beside
``make test``, so the two share one stage. Each run below says what else the
machine was doing.

The latest full run, with eight jobs and the machine to itself, was made on
the current RTL. It took 43 min 43 s, over the target: lint and elab 39 s,
test 2,146 s with the mutants (815 s) beside it, coverage 5 s and formal
97 s, 15,213 CPU seconds in its stages. It passed every stage (lines 99.4%,
branches 98.6%, 30 of 34 cover properties, 44 rows killed, m03 equivalent,
2 waived), and ``top-large_first_tie`` failed as its known-issue listing
says. No two-core run has been made on this RTL. Its 15,213 CPU seconds
would take about 127 minutes on two cores, over the target of 90, because
the two-core run below kept both cores busy for nearly all of its time
(10,624 CPU seconds in 90 min 52 s).

The clean-clone run on the RTL with read retry, with eight jobs, took
34 min 9 s: lint and elab 81 s, test 1,692 s with the mutants (743 s) beside
it, coverage 5 s and formal 98 s, 11,437 CPU seconds in its stages. It ran
beside two single-core resume measurements, and a layout was being stopped
in its first minutes, with the machine in swap. A second clean-clone run
of the same RTL and testbench, with the machine to itself, took 28 min 51 s:
lint and elab 22 s, test 1,471 s with the mutants (625 s) beside it,
coverage 4 s and formal 100 s, 10,390 CPU seconds in its stages, with the
same coverage and mutation results.

The two-core run on the RTL with read retry (``taskset -c 0,1``,
``CI_JOBS=2``) took 90 min 52 s, 52 s over its target: lint and elab 103 s,
test 5,195 s with the mutants (1,790 s) beside it, coverage 5 s and formal
147 s, 10,624 CPU seconds in its stages. It passed every stage (lines 99.4%,
branches 98.6%, 44 rows killed, m03 equivalent, 2 waived). It ran beside the
detailed router of the ``psb_resume`` layout, which held about 23 GB with
the machine 10 to 15 GB into swap, and beside the builds of three new tests.
That run was on the tree before those three tests (98 test targets). No
two-core run has been made with the machine to itself.

A clean-clone run of the tree with those tests (101 test targets), with eight
jobs and the machine to itself, took 29 min 16 s: lint and elab 26 s, test
1,521 s with the mutants (610 s) beside it, coverage 3 s and formal 96 s,
10,741 CPU seconds in its stages. Every stage passed, with 30 of 34 cover
properties hit.

=============== ============ ============ ============ ============
Stage           Walk, eight  Walk, two    Release,     Release,
                cores        cores        two cores    eight cores
=============== ============ ============ ============ ============
lint and elab   31 s         46 s         39 s         25 s
test            1,052 s      3,979 s      2,347 s      1,060 s
mutants         387 s,       1,331 s,     898 s        272 s
                beside test  beside test
coverage        3 s          5 s          2 s          3 s
formal          85 s         146 s        118 s        71 s
total           19 min 36 s  69 min 38 s  56 min 45 s  23 min 53 s
=============== ============ ============ ============ ============

The totals include the tool checks and the galois install. The eight-core
run used 7,390 CPU seconds in its stages and the two-core run 8,319. An
earlier eight-core run on this RTL, with the stages one after the other,
took 42 min 6 s and 11,086 CPU seconds beside a layout in swap. Three changes account for the difference: the mutant copies
compile the tests' own code without optimization (``TOP_TEST_OPT=0``), the
mutation run fills the cores that the longest tests leave idle, and the
large testbench is built first so that ``top-full_chain``, the
longest test, starts sooner. In the large build the tests' own code is 76
of the 101 MB of C++ that Verilator writes, and those files compiled in 263
CPU seconds without optimization, where the whole build at ``-Os`` took
1,430 (both beside a layout). Compiled that way, ``top-large_resume`` ran
60% longer and ``top-large_walk_bound`` 20% longer, which is why only the
mutant copies use it. In the two-core run the mutation run's baseline builds
and runs took 1,061 s. Both runs gave the figures of ``doc/coverage.rst``
and ``doc/mutants.rst``.

Other results
-------------

The formal proofs (``make formal``) are given in ``doc/formal.rst``, the
synthesis and the netlist runs (``make synth``, ``netlist-test`` and
``netlist-xstart``) in ``doc/gate_level.rst``, and the layout
(``make pnr``) in ``doc/layout.rst``.
