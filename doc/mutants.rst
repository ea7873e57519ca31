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
Rows m02 and m30 stayed in ``psb_resume_scan.sv`` (now lines 379 and 392)
and m16 in ``psb_fq.sv`` (now line 336), but their text is on several lines
of the file, so the script could not find them by text alone and their line
numbers were updated.

All three lost rows were control rows, so three control rows (m31 to m33)
were drawn with seed 2027 and ``draw --add --kind control --count 3``. The
``--kind`` option walks the same shuffled list but keeps only lines of the
given kind. The table again holds 30 rows, 15 of each kind.

The test of a row is chosen by unit. The bchenc, bchdec and wcq rows use the
unit's own testbench. Every other unit uses the top-level test that exercises
it most: ``top-fence_latency`` for pwrmon, ``top-fence_cases`` for fence,
``top-dram_error`` for rdma, ``top-resume_damage`` for resume,
``top-smoke_dump`` for regs and ``top-all_classes`` for seq, fq and ckpt.
Row m13 was moved to ``top-regs_cases`` once that test existed, because no
other test writes an out-of-range ``PAGES_PER_BLOCK``, and row m07 to
``top-one_channel``, the only test with a disabled channel.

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

``make mutants`` runs the rows of the units in ``MUTANT_UNITS``, which holds
the units whose own tests pass today. ``make mutants-all`` runs every row.
``MUTANT_JOBS`` (3) rows run at once, and each row has a wall-clock limit of
``MUTANT_TIMEOUT`` (600 s).

At the start of a run the script copies the repository, without ``build/``,
into ``build/mutants/source``, so that edits made during the run cannot mix
two versions of the RTL or testbench. Every row gets its own copy of that
snapshot in ``build/mutants/<id>/``. The script checks that the line still
holds the old text (if the file has shifted, the one other line holding it
is used), writes the new text and runs
``make -C build/mutants/<id> RTL=<copy> BUILD=build/mutants/<id> <test>``.
The make runs inside the copy because some fragments name ``rtl/`` directly.
The BCH vectors of the normal build are linked in, so galois runs once.
Before any row, every test is run once on an unmodified copy, and rows whose
test fails there are reported as not run.

A row is judged from the make result and its log:

=============== ============================================================
Result          Meaning
=============== ============================================================
killed          the test printed its FAIL line (an assertion and the cycle
                watchdog count)
survived        the test passed with the fault in place
build error     the compiler stopped, which is not a kill
time-out        the wall-clock limit ran out, which is not a kill
line gone       the old text is on no line, or on more than one
not run         the test fails on the unmodified design
=============== ============================================================

Results go to ``build/mutants/results.tsv`` and a summary line. The target
passes only when every row it ran was killed. A survivor needs a new test or
a proof of equivalence with eqy or mcy, and at most two may be waived, each
with its reason.

Results
-------

Two runs of ``make mutants-all`` were made, and neither covered every row.
In the first, only the rows of regs, bchenc, bchdec and wcq could run,
because the top-level tests of the other units still failed on the
unmodified design. The second was stopped after seven rows to free the
machine, and three of its rows timed out because the machine was loaded.
A third run, ``make mutants`` as CI runs it, took the seven rows of bchenc,
bchdec, wcq and regs and killed all seven. These are all the results so far.

===== ======= ======================== ===== ======== ==================== ========================
Row   Unit    File                     Line  Kind     Test                 Result
===== ======= ======================== ===== ======== ==================== ========================
m01   wcq     psb_wcq.sv               194   control  test-wcq             killed (both runs)
m02   resume  psb_resume_scan.sv       464   data     top-resume_damage    time-out
m03   resume  psb_resume_scan.sv       591   data     top-resume_damage    time-out
m04   rdma    psb_rdma_lane.sv         331   data     top-dram_error       time-out
m05   fence   psb_fence.sv             169   data     top-fence_cases      killed
m06   fq      psb_fq_place.sv          588   control  top-all_classes      killed
m07   fq      psb_fq_die.sv            88    data     top-one_channel      killed (alone)
m13   regs    psb_regs_cfg.sv          289   data     top-regs_cases       killed (CI run)
m21   bchdec  psb_bchdec_syn.sv        117   data     test-bchdec          killed
m22   wcq     psb_wcq.sv               253   data     test-wcq             killed
m25   bchenc  psb_bchenc.sv            304   control  test-bchenc          killed
m26   regs    psb_regs.sv              386   control  top-smoke_dump       killed
m29   regs    psb_regs_event.sv        90    control  top-smoke_dump       killed
===== ======= ======================== ===== ======== ==================== ========================

The other rows have not been run. The wcq rows fail the init sweep checks,
the bchdec row stalls the decoder until the testbench reports missing
codewords, and the bchenc row trips the skid buffer assertion. In regs, m26
leaves a command busy and m29 holds the event block in reset, which trips
its interrupt assertion.

Row m13 survived ``top-smoke_dump`` in the first run. It turns the
pages-per-block range check into ``(i_wdata == '0) && (i_wdata > ...)``,
which is never true, so a write of 0 or of more than the largest block would
be taken. The change is not equivalent. ``top-regs_cases``, which writes both
values and expects PSLVERR with the old value kept, is now its test and kills
it.

Row m07 survived ``top-all_classes``. It turns the enabled-die condition into
``chan_enable[CHAN] && DIE < DIES || DIE < dies``, which differs only when a
channel is disabled, and no test disabled one. Its test is now
``top-one_channel``, which enables one channel with two dies, and a run of
the row alone killed it.

Since the draw, ``psb_fq_place.sv`` was reworked, so rows m06 and m24 may
find their old text on another line, which the script follows, or report
their line as gone.
