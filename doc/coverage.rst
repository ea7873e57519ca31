Code coverage
=============

``make coverage`` measures line and branch coverage of the RTL over the
top-level tests of ``make test``. The target is 90% of the lines and 90% of
the branches of the ``rtl/`` files, counted over both builds together.

How it is measured
------------------

The small and the large top-level testbenches of ``make test`` are built with
Verilator's ``--coverage-line`` and ``--coverage-user``, so every top-level
test run writes coverage data and no test runs twice. ``dv/cov/cov.vlt``
turns coverage off for every file under ``dv/``, so the testbench, the BFMs
and the reference model carry no coverage points. A build with
``TOP_COVERAGE=0`` leaves the instrumentation out, as the mutant copies do.

Each top-level test passes ``+verilator+coverage+file+`` with a file of its
own, ``build/cov/data/<build>/<test>.dat``. After a pass it names the file in
``<test>.expected`` next to it, and a failed run leaves neither.
``top-power_cut_short`` starts three simulator runs and names three files, so
the suite makes 77 runs from 75 targets. A rebuild of the top deletes the
data of its old binary.

``make coverage`` runs no simulation. It only reads what the last ``make
test`` left, so it must come after it. It fails when a top-level test of
``make test`` has no ``.expected`` file, when a file named there is missing
or empty, or when a top build is older than its sources, since the data
would then describe another design.

Some tests are left out. ``top-model-check`` runs the reference model
alone and has no RTL, and tests listed in ``KNOWN_FAIL`` are not required.
``power-cut``, ``measure-dump`` and ``measure-resume`` are not part of
``make test``. The unit testbenches (bch, wcq, fq, pwr) are built without
coverage and are not measured.

The files are merged with ``verilator_coverage --write`` into
``build/cov/merged.dat``, and ``verilator_coverage --annotate`` writes the
annotated sources to ``build/cov/annotate`` (uncovered lines are marked
``%000000``). ``scripts/cov_summary.py`` reads the merged file and prints
the table per file and the totals to ``build/cov/summary.txt``, and lists
the uncovered lines and branches per file in ``build/cov/uncovered.txt``.

The script counts as follows. Points of every instance and of both builds
are added up by file, line, column and kind.

* A line is a source line named by a statement block point (Verilator's
  ``line`` points, which include ``case`` items) or by a branch point. It is
  covered when any point that names it was hit at least once.
* A branch is one of Verilator's ``branch`` points: the two arms of an
  ``if`` (including an ``else`` that is not written) and of a ``?:``.
* The SVA ``cover property`` statements are listed with their hit counts but
  do not enter the figures.

Note that Verilator 5.052 puts line points on procedural blocks only. A
continuous ``assign`` gets points only for the arms of a ``?:`` in it, so a
plain ``assign`` is in neither figure. The top-level wrappers and the
packages have no point that runs in simulation and so are not in the table.

The target fails when a test's data is missing, when an exclusion matches no
point, or when either total is below 90%. It prints PASS otherwise.

Exclusions
----------

Exclusions are kept in ``dv/cov/exclusions.txt``, one a line, with the file,
the lines and the reason. The script refuses an entry without a reason.

============================== ====================================================
Excluded code                  Reason
============================== ====================================================
``ifndef SYNTHESIS`` regions   Assertions, cover properties and the shadow state
                               they use. None of it is synthesized, and the
                               ``else $error`` actions run only when an assertion
                               fails, so in a passing suite they are never hit.
Constant functions             Called only to set a localparam, so they run at
                               elaboration and never in simulation, and they
                               build no logic.
============================== ====================================================

The constant functions are ``poly_degree`` and ``feedback_masks`` in
``psb_bch_enc``, ``parity_length`` in ``psb_bchenc`` and ``psb_bchdec``,
``low_mask`` in ``psb_bchdec_syn``, ``row_masks`` in ``psb_bchdec_gf_map``
and ``reduction_rows`` in ``psb_bchdec_gf_mul``. The SVA cover properties
sit inside the assertion regions but are counted on their own.

Unreachable ``default`` items and the clamps of configuration values are not
excluded. They stay in the figures as uncovered code.

Result
------

The ``make coverage`` run that followed ``make test`` in the CI stages on the
RTL of this commit:

============ ============== ======== ===========
Figure       Target         Measured Points
============ ============== ======== ===========
Lines        at least 90%   99.3%    4,005 of 4,033
Branches     at least 90%   98.3%    1,331 of 1,354
Cover props  listed only    13 of 13 each hit at least 20 times
============ ============== ======== ===========

Every one of the 75 test targets that ``make test`` requires to pass did so,
and ``make coverage`` merged their 77 files in 2 s. The run was a clean
clone of the RTL of this commit with an empty HOME, on two cores. The
earlier flow, which built separate coverage testbenches and ran every test a
second time on them, gave the same figures as the merged flow on the RTL
before the phase budget, range check and pass 2 work. ``make coverage``
writes the uncovered lines and branches to ``build/cov/uncovered.txt``.

The uncovered code that is left shows where the top-level tests are thin:

* ``psb_ckpt_journal``: the journal cut while the journal reader is
  advancing is reached only by ``top-budget_journal_issue``, which searches
  for the JOURNAL budget that expires in the cycle a journal page would be
  issued. ``top-budget_journal_read`` and ``top-large_budget_journal_read``
  let the budget expire while a journal page is being read from DRAM, which
  does not reach it.
* ``psb_resume_scan``: a pass 1 that finds no valid generation, a scan list
  entry naming a channel or die the build lacks, a trailer with a bad header,
  a wait for the list grant, and the clamp of ``PAGES_PER_BLOCK``, which the
  write check now keeps from being reached.
* ``psb_resume_check``: the chain link checks that reject a bad link count
  or a bad link (lines 347 and 350), and the two early returns of the beat
  mask function (lines 109 and 110).
* ``psb_resume_newest``: a seal page that is the first page seen of a newer
  generation (lines 81 to 83).
* ``psb_fq_pool`` and ``psb_fq_die``: a pool count written above the list
  size, a read of the reserve window, a program failure on a die that is
  already refilling or at page 0, a refill fetch that is not accepted at once, and
  the free page figure saturating at its maximum.
* ``psb_fq_place``: no top-level test makes the last check of a program
  fail in ``D_WRITE`` (line 374) or finds the read already done in
  ``D_READ`` (line 328).
* ``psb_fq_done``: ``C_SEND`` (its ``default`` item) never waits for the
  previous completion to leave.
* ``psb_regs_cfg``, ``psb_regs_log`` and ``psb_resume_result``: the
  saturating arm of their helper functions.
* ``psb_wcq``: the age order of the insert and flush buffers when both hold
  a request (lines 291 to 296), and a ``default`` item of the state write.
* ``psb_seq`` and ``psb_resume_scan``: ``default`` items of their step and
  phase ``case`` statements.
