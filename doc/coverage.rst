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
the suite makes 109 runs from 107 targets. A rebuild of the top deletes the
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

The figures come from the ``make coverage`` stage of the clean-clone
``.ci/run`` of the current RTL, with eight jobs.

============ ============== ======== ===========
Figure       Target         Measured Points
============ ============== ======== ===========
Lines        at least 90%   99.4%    4,398 of 4,424
Branches     at least 90%   98.6%    1,465 of 1,486
Cover props  listed only    30 of 34 see below
============ ============== ======== ===========

``make coverage`` merged 109 simulator runs of 107 test targets in 5 s, and
writes the uncovered lines and branches to ``build/cov/uncovered.txt``.

Three cover properties of the resume walk were never hit. Two passing
copies of one page never gave their verdicts in the same cycle
(``c_page_verdicts_same_seq`` in ``psb_resume``), no stop met a wanted page
whose full read was not yet commanded (``c_dropped_want``), and no seal copy
arrived below a kept copy of the same page (``c_same_page_lower`` in
``psb_resume_newest``). The last one cannot happen at the top level, because
a die reads its entries in list order, so the second copy of a page always
sits higher. A trailer verdict and a page verdict in the same cycle
(``c_scan_and_fetch_verdicts``) are hit by ``top-full_chain`` and
``top-large_dram_errors``, and the verdicts of two copies in consecutive
cycles (``c_same_seq_back_to_back`` in ``psb_resume_fetch``) by
``top-large_copy_adjacent``.

Of the eleven cover properties of read retry, ten are hit. Three of them are
hit by these tests:

* ``c_shifted_loses`` in ``psb_resume_fetch``, by
  ``top-retry_default_kept``. A copy decoded at the default level gives its
  verdict first, and a lower copy that passed only at a shifted level then
  loses to it. ``top-retry_failed_program`` has the other order, in which
  the retarget replaces the shifted copy (``c_shifted_replaced``).
* ``c_kept_replaced`` in ``psb_resume_seal``, by
  ``top-retry_seal_replaced``. A seal copy kept at a shifted level in the
  first round is replaced by a lower copy that passes at a shifted level in
  the second round.
* ``c_kept_level_used`` in ``psb_resume_walk``, by
  ``top-retry_drifted_entries``. In pass 2 a die moves on to a later entry
  whose remembered level from pass 1 is not the default.

``c_two_fails`` in ``psb_resume_result`` is not hit. The result block
takes failed trailer reads on one input and failed page reads on the other,
so the property needs a trailer read and a page read that both fail every
attempt to give their verdicts in the same cycle. On the small build both
reads go through its one decoder, whose codewords leave in the order they
went in. The large build has two decoders, but no test of ``make test``
puts the two reads on different decoders with read times that line them up.

The README lists the unhit properties among the known issues.

The uncovered code that is left shows where the top-level tests are thin:

* In ``psb_ckpt_fill``, the arm that drops a held record once it is used
  while drain is off or the page is closing (lines 122 and 123) is the
  branch of mutation row m28 (waived, see ``doc/mutants.rst``). A record is
  only taken while drain is on and before a close begins, and at the top
  level drain cannot end, nor a close begin, while a record is held.
* In ``psb_ckpt_journal``, the arm of the ``?:`` that goes straight to
  ``RUN_DONE`` after the bitmap when there are no tag pages (line 118) is
  never taken, because both builds have tag pages (2 and 8).
* In ``psb_fq_pool``, the clamp of a pool count written above the list
  length (line 170) is not reached, because ``psb_regs`` already refuses
  such a write to the window. The guard for a short last group of the pool
  page sum (line 244) is always true, since both builds have a multiple of
  eight die slots (32 and 64). In ``psb_fq_die``, no top-level test fails a
  program on a die that is already refilling (line 161), or makes a refill
  fetch wait because a window access holds the block list RAM in the same
  cycle (line 171).
* In ``psb_fq_place``, no top-level test makes the die picked in
  ``D_PICK`` fail the final check in ``D_WRITE`` (line 374).
* In ``psb_rdma_lane``, the arm for a word that the valid length of a job
  cuts in the middle (lines 296 and 297) is not reached. Journal pages are
  planned in 1 KiB units, the write check keeps the bitmap length a
  multiple of 1 KiB and data, seal and tag pages always carry the full
  payload, so every job ends on a word boundary.
* ``psb_pwrmon_health`` (line 161), ``psb_regs`` (line 506) and
  ``psb_resume_seal`` (line 226) each have a ``default`` item in a fully
  decoded case over a two-bit state with four named values.
* In ``psb_seq``, the ``default`` item of the command case (line 450) is
  not reached, because ``psb_regs`` refuses a command code above
  ``CMD_RESUME``. No top-level test makes
  the sequencer wait in ``STEP_QUIESCE_IDLE`` for the fence, the wcq or a
  pending checkpoint command (line 304), or wait in ``STEP_DRAIN_END`` for
  the previous checkpoint command to be taken (line 333).
* ``psb_regs_cfg`` never takes the full-width arm of ``low_mask`` (line
  135), because every field that calls it is narrower than 32 bits.
  ``psb_regs_log`` (line 174) and ``psb_resume_result`` (line 56) have a
  saturating arm in their 16-bit counters, and no top-level test counts up
  to 65,535.
* The early returns of ``pool_value_ok`` in ``psb_regs`` (lines 173 and
  174) and of ``pages_below`` in ``psb_resume_check`` (lines 103 and 104)
  are counted as never taken, but they do run. Every block list write from
  the testbench passes line 173, and in the merged data the body of each
  function is entered more often than the ``else`` of its first ``if`` is
  taken (17,241,141 against 16,560,712 times for ``pool_value_ok``). These
  and the first line of ``next_level`` in ``psb_resume_pkg`` (line 98)
  are the only ``if ... return`` statements in the RTL, and Verilator
  5.052 records no hit for any of them.
* In ``psb_resume_scan``, no top-level test gives pass 1 a trailer that
  decodes but fails its header check (lines 412 and 413), or ends pass 1
  without a valid generation (lines 421 to 423 and the ``else`` arm of line
  607). The clamps of ``PAGES_PER_BLOCK`` to 512 pages (line 564) and of
  ``RETRY_COUNT`` to 8 (line 576) are not reached, because the write checks
  already refuse larger values. In ``psb_resume_walk`` the
  ``default`` item of the verdict state case (line 408) is not reached,
  since the state has three named values that cycle in order. In
  ``psb_resume_seal``, no test of ``make test`` has a copy pass at a shifted
  level while a lower copy is already kept (the ``else`` of line 195).
* In ``psb_wcq``, no top-level test has the insert and the flush buffer
  holding a request at the same time, so the age order between them (lines
  291 to 296) is never set. The ``default`` item of the flush operation
  case (line 406) cannot be reached. The case runs only after the check at
  lines 346 to 350 has passed, and that check refuses any other flush
  operation.
