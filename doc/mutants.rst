Mutation check
==============

We check the tests by breaking the RTL on purpose. A mutant is a one-line
fault, such as ``&&`` turned into ``||``, placed in a copy of ``rtl/`` and run
against the test that should notice it. A test that fails has killed the
mutant. A mutant that passes shows a hole in the tests, unless the change does
not alter behaviour at all.

The table
---------

The mutants are listed in ``dv/mutants/mutants.tsv``, one row each. Every row
is a deliberate test bug and is applied only to a copy, never to the design.

=========== ============================================================
Column      Content
=========== ============================================================
``id``      row name (``m01`` and so on), also the row's build folder
``unit``    the unit the file belongs to
``file``    RTL file under ``rtl/``
``line``    line number at the draw, or where a followed line is now
``kind``    ``control`` or ``data``, by the rule below
``old``     the line as drawn, without its indent
``new``     the same line with the fault
``test``    make target that should catch the fault
=========== ============================================================

The 30 rows were drawn once by ``scripts/mutants.py draw`` with seed 2026.
The script lists every candidate line and shuffles the list with ``shuf``,
whose random source is a file of bytes hashed from the seed, so the draw can
be repeated. Walking the shuffled list, it keeps the first 15 control lines
and the first 15 data lines. Rows are never redrawn. A row leaves the table
only if it does not build or its line is gone. New rows come from
``draw --add`` with a seed not used before, on lines not yet in the table.
The draw compares candidates with the lines the rows hold now, not with
their numbers at the draw, since the files shift.

After the seq, ckpt, fq and resume files were split and rewritten, three
rows lost their lines and left the table:

===== ====================== ==============================================
Row   File at the draw       Why the line is gone
===== ====================== ==============================================
m06   ``psb_fq_place.sv``    the status state machine with ``S_FINISH`` no
                             longer exists
m17   ``psb_ckpt.sv``        the sequencer load loop became a combinational
                             block in ``psb_ckpt_job.sv``, and its text is
                             on three lines of the ckpt files
m27   ``psb_seq.sv``         the command capture in ``psb_seq_cmd.sv`` is
                             now a plain ``if``, not ``end else if``
===== ====================== ==============================================

Four rows were followed to the place where their unchanged line is now,
with the same statement around it. These are the same lines, not new draws.
Row m28 moved with the record register to ``psb_ckpt_fill.sv`` (line 123).
Rows m02 and m30 stayed in ``psb_resume_scan.sv`` (now lines 375 and 388)
and m16 in ``psb_fq.sv`` (now line 354), but their text is on several lines
of the file, so the script could not find them by text alone and their line
numbers were updated, the last time when resume and fq gained the page read
ports of each decoder.

All three lost rows were control rows, so three control rows (m31 to m33)
were drawn with seed 2027 and ``draw --add --kind control --count 3``. The
``--kind`` option walks the same shuffled list but keeps only lines of the
given kind. The table again holds 30 rows, 15 of each kind.

When the read path of fq was reworked so that both decoders can take page
reads at once, the line of m09 (the channel pop of a decoder's single read
queue) was gone, and m09 left the table. One control row, m34, was drawn in
its place with seed 2028 and ``draw --add --kind control --count 1``.

The walk across all dies rewrote the scan sequencer and the fetch slots, and
the lines of m02, m30 and m34 were gone, so those three rows left the table.
Ten rows, m35 to m44, were then drawn with seed 2035 over the lines that
changed since release 1.0 in ``psb_resume*.sv`` and ``psb_fq_read.sv``
(``draw --add --count 10 --since 68e1252 --files 'psb_resume*.sv'
psb_fq_read.sv``), five control and five data, and the table was committed
before any of them ran. The ``--since`` option keeps only candidate lines
that ``git diff`` shows as added since that revision. The table now holds
37 rows.

Read retry rewrote the line of m38 (the page table write of the fetch
slots), so m38 left the table. Eleven rows, m45 to m55, were then drawn over
the lines that read retry added in ``psb_resume*.sv``, ``psb_fq_read.sv``,
``psb_fq_place.sv`` and ``psb_regs*.sv``: ten with seed 2036 (``draw --add
--count 10 --since 12989fe``), five control and five data, and one data row
with seed 2037 (``--kind data --count 1``) in place of m38. The test of each
new row was chosen by reading which test reaches its line, and the table was
committed before any of them ran. The table now holds 47 rows.

The order of levels, ``next_level()``, was then moved out of
``psb_resume_walk.sv`` and ``psb_resume_seal.sv``, which held the same
function each, into ``psb_resume_pkg.sv``. Rows m51 and m54 were followed to
their unchanged lines there (lines 100 and 98). These are the same lines, not
new draws, but a fault on them now reaches both the walk and the seal check.
In a package the select is a package variable whose initial value reads the
plusarg, since a package has no ``initial`` block. Both rows were run again
on their tests (``scripts/mutants.py run --ids m51 m54``) and both are
killed; m54 now dies on the walk's assertion rather than the seal check's.

At the draw the test of a row is chosen by unit: the unit's own testbench
for bchenc, bchdec and wcq, and otherwise the top-level test that exercises
the unit most. Since a row only needs some test that kills it, each row now
has the cheapest one we found. Every small-build row was run on the mutant
copy against the cheap top-level tests in order of their run time
(``top-regs_cases``, ``top-log_cases``, ``top-health_reset``,
``top-fence_latency``, ``top-dram_error``, ``top-smoke_dump``,
``top-one_channel``, ``top-resume_no_dump``, ``top-resume_basic``) and takes
the first that killed it. Row m22 is killed by ``top-flush_at_fence``. Rows
m05, m08 and m23 survived every one of them and keep ``top-fence_cases``,
``top-all_classes`` and ``top-resume_stop`` (the only test with a power
fault during a resume). Row m12 can only be seen on the large build and
keeps ``top-large_read_turns``, which also kills m04 at its first reset. No
row uses a unit testbench now, so the mutation run builds only the two
top-level copies.

Candidate lines
---------------

Lines are taken from the unit files ``rtl/psb_<unit>*.sv`` (including
``psb_bch_enc.sv`` for bchenc). Packages, the wrappers (``psb_sync``,
``psb_ram_*``, ``psb_fifo``) and the tops are left out. So are comments,
declarations, lines inside ``ifndef SYNTHESIS`` blocks, and lines on which no
operator applies.

A line is control when it belongs to an ``if``, ``case`` or loop condition or
a case item label, or when it assigns (or connects a port to) a name
containing ``state``, ``phase``, ``mode``, ``valid``, ``ready``, ``busy``,
``done``, ``count``, ``cnt`` or ``ptr``. Every other line is data. For
example ``assign o_win_ready = ...`` is control and ``fill_r <= fill_r +
1'b1`` is data.

Operators
---------

The fault on a drawn line is chosen, from the seed, among the operators that
apply to it:

* ``==`` to ``!=`` and ``!=`` to ``==``
* ``&&`` to ``||`` and ``||`` to ``&&``
* ``<`` to ``<=``, ``>`` to ``>=`` and ``>=`` to ``>``
* ``+`` to ``-``
* ``1'b1`` to ``1'b0`` and ``1'b0`` to ``1'b1``
* a leading ``!`` or ``~`` removed
* a sized decimal or hex constant plus one (``4'd2`` to ``4'd3``)
* ``|`` to ``&``, ``&`` to ``|`` and ``^`` to ``|``

Note that ``<=`` is never changed, because it is usually the non-blocking
assignment. Part selects (``+:``) and the reduction operators ``~&``, ``~|``
and ``~^`` are left alone, and a constant is not raised past its width.

Running a row
-------------

``make mutants`` runs every row, or the rows of the units in
``MUTANT_UNITS`` when that is set. ``MUTANT_JOBS`` (3) rows run at once, and
each row has a wall-clock limit of ``MUTANT_TIMEOUT`` (600 s).

At the start of a run the script copies the repository, without ``build/``,
into ``build/mutants/source``, so that edits made during the run cannot mix
two versions of the RTL or testbench. It then makes one more copy,
``build/mutants/copy``, in which every row to be run is placed behind a
select, in the way mcy builds its mutants. The row's statement or ``if``
condition becomes a choice between the new and the old text, and the module
reads the select from the plusarg ``+mutant=<n>``:

.. code-block:: systemverilog

   turn_r <= (mutant_select == 12) ? (... ar_pick + 1'b0) : (... ar_pick + 1'b1);

With no row selected every choice gives the old text, so the copy computes
what the design computes. With row n selected it computes what the design
with that one line changed computes. The lines that the copy uses are listed
in ``build/mutants/copy/mutants.txt``. The script checks that each row's
line still holds the old text before it builds the choice. If the file has
shifted, the line nearest to the row's number that holds it is used, and two
such lines at the same distance count as the line gone. A row drawn on the
continuation of a statement (m40, the second line of an ``assign``) places
the whole statement behind the select, with the fault on its own line.

One ``make -k`` in the copy then builds every testbench the rows need once
and runs each of their tests with no row selected (``build/mutants/base``).
A row whose test fails there is reported as not run. Each row then runs its
test in ``build/mutants/rows/<id>``, which links the testbenches built in
``base``, with ``SIM_ARGS=+mutant=<n>`` (the Makefile passes ``SIM_ARGS`` to
every simulation run). The copies are built with ``TOP_COVERAGE=0``, since
only the tests of the design feed ``make coverage``. The wcq and fq
testbenches are rebuilt every time their test runs, so a row on ``test-wcq``
or ``test-fq`` would build them again, and no row uses them. The BCH vectors
of the normal build are linked in, so galois runs once.

``scripts/mutants.py run --ids <rows> --test <target>`` runs rows against
another target, which is how the cheaper tests above were found.

A row is judged from the make result and its log:

=============== ============================================================
Result          Meaning
=============== ============================================================
killed          the test printed its FAIL line (an assertion and the cycle
                watchdog count)
survived        the test passed with the fault in place
equivalent      not run, shown equal to the design (``settled.tsv``)
waived          not run, waived with a reason (``settled.tsv``)
build error     the compiler stopped, which is not a kill
time-out        the wall-clock limit ran out, which is not a kill
line gone       the old text is on no line, or on more than one
not run         the test fails on the copy with no row selected
=============== ============================================================

Results go to ``build/mutants/results.tsv`` and a summary line. The target
passes only when every row it ran was killed. A survivor needs a new test or
a proof of equivalence with eqy or mcy, and at most two may be waived, each
with its reason.

Results
-------

The figures come from the ``make mutants`` stage of the clean-clone
``.ci/run`` of the current RTL, with eight jobs, beside the tests of
``make test`` and with nothing else on the machine. The stage took 815 s, of
which the builds of the two top-level copies and their runs with no row
selected took 661 s. All 44 rows that run were killed, m03 is equivalent and
m28 and m33 are waived. On the RTL of the walk across all
dies the 34 rows then in the table were killed in the same way, in 1,331 s
on two cores.

Row m04 raises a lane's seal wait whenever the lane has a word at its output.
It survives ``top-dram_error``, which runs on the small build with one lane,
and ``top-large_dump`` stops on ``a_quiet_in_reset`` in ``psb_rdma_lane``, so
that is its test. Row m12 keeps the DRAM read arbiter's turn on the lane it
just served. With one lane the turn is always 0, so the small build cannot
see it, and in ``top-large_dump`` and ``top-large_dram_errors`` a lane that
keeps the turn stops asking once its buffer is full, so the other lane is
still served. The interface specification now says how the lanes take turns
on the read channel, and ``top-large_read_turns`` holds ARREADY low at three
points of a large dump until both lanes' buffers are empty and checks that
the reads after each stall alternate. On the m12 copy (built by hand with the
one line changed) the reads after the stalls went 0 0 0 0 0 0 0 0 1 1 ...,
and the test failed on all three stalls. It passed on the design, with 16
alternating reads after each stall, so it is m12's test now.

In the table, ``Line`` is where the row's text is now. The line of the
draw, which the edits above it have moved, is in ``dv/mutants/mutants.tsv``.

===== ======= ======================== ===== ======== ==================== ===================
Row   Unit    File                     Line  Kind     Test                 Result
===== ======= ======================== ===== ======== ==================== ===================
m01   wcq     psb_wcq.sv               206   control  top-dram_error       killed
m03   resume  psb_resume_scan.sv       563   data     top-resume_damage    equivalent (eqy)
m04   rdma    psb_rdma_lane.sv         347   data     top-large_read_turns killed
m05   fence   psb_fence.sv             171   data     top-fence_cases      killed
m07   fq      psb_fq_die.sv            96    data     top-one_channel      killed
m08   ckpt    psb_ckpt_journal.sv      273   data     top-all_classes      killed
m10   fq      psb_fq_pool.sv           205   data     top-regs_cases       killed
m11   fq      psb_fq_read.sv           254   data     top-regs_cases       killed
m12   rdma    psb_rdma.sv              426   data     top-large_read_turns killed
m13   regs    psb_regs_cfg.sv          345   data     top-regs_cases       killed
m14   resume  psb_resume_table.sv      368   data     top-regs_cases       killed
m15   rdma    psb_rdma.sv              225   control  top-dram_error       killed
m16   fq      psb_fq.sv                354   control  top-dram_error       killed
m18   rdma    psb_rdma.sv              406   data     top-regs_cases       killed
m19   resume  psb_resume_table.sv      153   control  top-regs_cases       killed
m20   ckpt    psb_ckpt_seal.sv         241   data     top-dram_error       killed
m21   bchdec  psb_bchdec_syn.sv        117   data     top-resume_no_dump   killed
m22   wcq     psb_wcq.sv               265   data     top-flush_at_fence   killed
m23   seq     psb_seq.sv               259   control  top-resume_stop      killed
m24   fq      psb_fq_place.sv          333   control  top-dram_error       killed
m25   bchenc  psb_bchenc.sv            304   control  top-regs_cases       killed
m26   regs    psb_regs.sv              521   control  top-regs_cases       killed
m28   ckpt    psb_ckpt_fill.sv         123   control  top-all_classes      waived
m29   regs    psb_regs_event.sv        89    control  top-regs_cases       killed
m31   rdma    psb_rdma.sv              465   control  top-dram_error       killed
m32   pwrmon  psb_pwrmon.sv            133   control  top-regs_cases       killed
m33   regs    psb_regs_log.sv          164   control  top-smoke_dump       waived
m35   resume  psb_resume_newest.sv     122   control  top-resume_damage    killed
m36   resume  psb_resume_scan.sv       239   data     top-resume_damage    killed
m37   resume  psb_resume_walk.sv       400   control  top-resume_damage    killed
m39   fq      psb_fq_read.sv           343   data     top-resume_damage    killed
m40   fq      psb_fq_read.sv           218   data     top-resume_damage    killed
m41   fq      psb_fq_read.sv           216   data     top-resume_damage    killed
m42   resume  psb_resume_walk.sv       572   control  top-resume_damage    killed
m43   resume  psb_resume_scan.sv       429   control  top-resume_damage    killed
m44   fq      psb_fq_read.sv           385   control  top-resume_damage    killed
m45   resume  psb_resume_seal.sv       171   data     top-retry_seal       killed
m46   resume  psb_resume_fetch.sv      164   data     top-retry_levels     killed
m47   resume  psb_resume_seal.sv       176   control  top-retry_seal       killed
m48   regs    psb_regs_cfg.sv          153   data     top-retry_regs       killed
m49   resume  psb_resume_scan.sv       242   data     top-resume_stop      killed
m50   resume  psb_resume_seal.sv       200   data     top-retry_seal       killed
m51   resume  psb_resume_pkg.sv        100   control  top-retry_levels     killed
m52   resume  psb_resume_seal.sv       230   control  top-retry_seal_stop  killed
m53   resume  psb_resume_scan.sv       460   control  top-resume_fallback  killed
m54   resume  psb_resume_pkg.sv        98    control  top-retry_seal       killed
m55   resume  psb_resume_seal.sv       292   data     top-retry_seal       killed
===== ======= ======================== ===== ======== ==================== ===================

With their tests of the table, most rows die on an assertion or a testbench
check within the first cycles of the test:

===== ==================== ===================================================
Row   Test                 What stops it
===== ==================== ===================================================
m01   top-dram_error       the wcq sweep never ends, so the host model sees
                           its first completions refused
m04   top-large_read_turns ``a_quiet_in_reset`` in ``psb_rdma_lane`` at the
                           first reset
m10   top-regs_cases       an APB access to the pool window (0x4000) never
                           completes
m11   top-regs_cases       ``a_status_known`` in ``psb_fq_read``
m13   top-regs_cases       ``a_geometry_legal`` in ``psb_regs_cfg``
m14   top-regs_cases       ``a_scan_answer_expected`` in ``psb_regs``
m15   top-dram_error       ``a_dram_error_burst`` in ``psb_regs``
m16   top-dram_error       ``a_status_not_owed`` in ``psb_fq_place``
m18   top-regs_cases       ``a_dram_error_burst`` in ``psb_regs``
m19   top-regs_cases       ``a_quiet_in_reset`` in ``psb_resume_table``
m22   top-flush_at_fence   ``a_no_stray_response`` in ``psb_fence``
m25   top-regs_cases       ``a_skid_only_when_full`` in ``psb_bchenc``
m26   top-regs_cases       the RELEASE command stays busy
m29   top-regs_cases       ``a_irq_bits_sourced`` in ``psb_regs_event``
m31   top-dram_error       a data page differs from the model's
m32   top-regs_cases       ``STATUS`` never shows the power good
m35   top-resume_damage    the result registers differ from the model's
m36   top-resume_damage    the 2,000,000-cycle watchdog
m37   top-resume_damage    the 2,000,000-cycle watchdog
m39   top-resume_damage    the 2,000,000-cycle watchdog
m40   top-resume_damage    ``a_command_die_free`` in ``psb_fq_read``
m41   top-resume_damage    ``a_command_die_free`` in ``psb_fq_read``
m42   top-resume_damage    ``a_order`` in ``psb_resume_walk``
m43   top-resume_damage    ``a_pass2_settled`` in ``psb_resume_scan``
m44   top-resume_damage    ``a_kind_owner`` in ``psb_fq_read``
m45   top-retry_seal       ``a_copies_bounded`` in ``psb_resume_scan``
m46   top-retry_levels     ``RESUME_PAGES`` is 0, the model's 36
m47   top-retry_seal       the test's limit: the scan is not done 3,000,000
                           cycles after RESUME
m48   top-retry_regs       a write of ``RETRY_COUNT`` is not refused
m49   top-resume_stop      ``a_reads_done_at_end`` in ``psb_top``
m50   top-retry_seal       a trailer read that the model's seal check does
                           not make
m51   top-retry_levels     ``a_levels_once`` in ``psb_resume_walk``
m52   top-retry_seal_stop  ``a_no_request_when_stopping`` in ``psb_resume_scan``
m53   top-resume_fallback  ``a_start_idle`` in ``psb_resume_seal``
m54   top-retry_seal       ``a_levels_once`` in ``psb_resume_walk``
m55   top-retry_seal       ``a_seal_level`` in ``psb_resume_scan``
===== ==================== ===================================================

Row m21 stalls the decoder's syndrome input, and rows m36, m37 and m39 stall
the resume walk and the read table. Their tests run to the 2,000,000-cycle
watchdog, which makes them the slowest rows. Rows m20 and
m24 stall the seal and the page dispatch, and ``top-dram_error`` stops when
the dump's interrupt has not come after 400,000 cycles. Row m08 rounds the
journal end down instead of up. ``top-all_classes`` ends its journal at 0x1A00, which is not a whole
KiB, and its payload check against the model fails.

Row m23 ignores a power fault during a resume. It passed
``top-all_classes``, which never resumes, so its test is now
``top-resume_stop``. On the same mutant build that test failed because the
scan kept reading after the fault (168 reads) and ``RESUME_STOPPED`` stayed
at 0.

Of the rows drawn over read retry, four survived the tests chosen at the
draw. Rows m47 (no read in the seal check's second round) and m55 (the
check's copy taken as used at every start) survived ``top-resume_damage``,
which runs with retry off, and ``top-retry_seal`` kills both. Row m49 ends a
stop while the fetch slots are still busy. It survived
``top-resume_damage``, which has no stop, and ``top-resume_stop`` kills it.
Row m52 lets the seal check run on through a stop. It survived
``top-retry_stop`` and ``top-resume_stop``, whose faults come in pass 1 and
pass 2, not in the seal check, and no test stopped a RESUME there. The new
test ``top-retry_seal_stop`` raises the fault when the seal check reads a
copy again at level 1 and fails when the copy is read at level 3 after it,
or when any read is commanded after the stop ends. It passes on the design,
and on the m52 copy the check asks for the level 3 read while the scan
stops, which ``a_no_request_when_stopping`` in ``psb_resume_scan`` catches.
It is m52's test.

Row m03 turns the clamp of ``PAGES_PER_BLOCK`` to the scan's block size from
``>`` into ``>=``. Both forms give the block size when the two are equal, so
the change cannot be seen. ``make mutant-m03-proof`` copies ``rtl/`` twice,
applies the row to one copy with ``dv/mutants/apply_row.py`` and runs
``dv/mutants/m03.eqy``, which compares ``psb_resume_scan`` at its default
parameters (8 channels, 4 dies) with the ``sat`` strategy. On the release
RTL it proved all 1,565 partitions equivalent in 117 s. Its file lists now
also name the RAM wrappers and ``psb_resume_walk.sv``, and on the RTL of the
walk across all dies it proved all 3,400 partitions equivalent in 464 s. With
read retry the lists also name ``psb_resume_seal.sv``, and on that RTL it
proved all 5,807 partitions equivalent in 456 s. The
clamp does not depend on either parameter.

Row m34 changed the loop head in ``psb_resume_fetch`` that picked the first
waiting page and the first free slot, and was proved equivalent on the
release RTL by a SymbiYosys miter with the slots renumbered. The walk across
all dies replaced that loop with per-die slots, the row's line is gone and
the row left the table, and its proof files went with it.

Waivers
-------

Row m28 is waived. It survived ``top-all_classes``. It changes the branch
that drops a held record once the record is used while drain is off or the
page is closing. A record is taken
only while drain is on and no close has begun, and closing begins only with
no record held. Drain then ends through the finished check, which also needs
no record held, through reset, which clears the record, or through a new
``CK_START``, which the sequencer sends only from QUIESCE, before the drain.
So the branch is not reached from the top level, and no test can tell the
fault apart. Note that this is an argument and not a proof. At the
``psb_ckpt`` level a ``CK_START`` during the drain does reach the branch, so
eqy on the unit would not show the two equal, and a proof over the whole top
was not tried.

Row m33 is waived. It survived ``top-smoke_dump``. It runs the drop count
loop once more, over ``refused[LISTED_EVENTS]``, one bit past the end of the
vector. In SystemVerilog that bit reads as X. Verilator, which all our tests
use, behaves as if it read 0, so the count does not change. On the m33 build
``top-log_cases`` (whose model drops 7 entries), ``top-log_dump`` and
``top-log_irq`` all passed, as on the clean build, and Verilator's lint run
on ``psb_regs_log`` gives no warning for the select. No equivalence check
was run on this row. Both allowed waivers are used.

Continuous integration
----------------------

CI runs ``make mutants`` with ``MUTANT_JOBS`` set to the machine's job
count and ``MUTANT_TIMEOUT=1800``, which covers the rows of every unit.
Every unit's own tests pass in ``make test``, so every unit's rows are in.
Because one copy holds all rows, the run costs two top-level builds (small
and large), one run of each of the fifteen tests with no row selected, and
one test run for each row. The builds take nearly all of it.

Rows shown equivalent or waived are listed in ``dv/mutants/settled.tsv``. The
script does not run them, reports them as ``equivalent`` or ``waived`` and
counts them as settled, and it stops when that file holds more than two
waived rows. Their proofs and reasons are above.
