Dump ordering model
===================

``model/dump_order.m`` is a Murphi model of how dump pages reach flash and how
resume picks a generation afterwards. It covers the flash queue's placement,
program completions in any order, program failures and retargets, the seal
gate in the checkpoint unit, a power cut at every step, and the resume choice
between the new generation and the one before it. It is a message-level model:
lanes, channels and pipeline timing are not in it.

The model
---------

Three dies share five dump blocks of two pages each. Dies 0 and 1 hold the
three pool blocks, dies 1 and 2 hold the two reserve blocks, so die 2 can only
take retargets and the seal. A sixth block holds the older generation, a data
page and its seal, and a start state picks whether that older seal is good or
damaged.

The dump has two data pages, each holding one acknowledged entry, and the seal.
The checkpoint issues a data page only while the free count (pool pages left,
reserve excluded, minus first attempts not yet placed) covers that page and the
seal. Otherwise the entry is skipped. Once every data page has a final
completion and nothing is queued or in flight, the seal is built and listed
pages are those that completed placed.

The flash queue places any queued page on any idle die whose current block may
take it: a first attempt needs a pool block, a retarget or the seal may use
either kind. This is a superset of the round-robin pick in the RTL. Each die
walks its pool blocks and then its reserve blocks in order, page by page. A
program ends with a status:

* pass, and the page holds a good copy;
* fail, and the page reads back erased, as a damaged copy whose header decodes
  but whose payload does not check, or intact.

A failure abandons the block of the failed page if the die is still in it, and
the page is queued again with the same sequence number. After the third
retarget fails, the page completes with placed = 0 (the seal then ends the dump
with seal-failed). A page that finds no die with space of its kind completes
with placed = 0 at once.

Power cuts are checked in every reachable state rather than as a rule. An
invariant takes each program in flight, lets it leave an erased, damaged or
good page, runs resume on the result and checks the outcome. This covers a cut
at any step with no extra states, and it keeps the deadlock check meaningful.
The end states (seal completed, seal failed) loop back to the start.

Resume follows the scan: a block is read up to its first erased page, the
newest generation is the newest one with any decodable header, up to four seal
copies of it are tried in scan order until one reads in full, and every page
the seal lists as placed must have a good copy of that generation. Otherwise
resume falls back once to the older generation, and if that fails too it
reports no valid dump.

Checks
------

===================================================== ===============================================
Invariant                                             Meaning
===================================================== ===============================================
power cut at this step picks a complete generation    after any cut, a good seal copy on flash means
                                                      the new generation is chosen, the chosen
                                                      generation has a good copy of every page its
                                                      seal lists, and those pages (and their entries)
                                                      were placed. Falling back needs a good older
                                                      seal, and "no valid dump" needs a bad one.
seal issued only when nothing is outstanding          the seal is queued or in flight only after
                                                      every data page has a final completion
a completed seal implies every listed page completed  a good seal copy, or a seal reported placed,
                                                      means every page it lists has a good copy
a generation never has more seal copies than tried    seal copies on flash plus the one in flight
                                                      never exceed the four that resume tries
no written page after an erased one in a block        what the scan relies on to end a block
at most one program per die and per page              no two programs on one page
===================================================== ===============================================

The verifier also checks for deadlock (no state without a successor), and
cover statements confirm that the runs reach a completed seal, a failed seal,
a skipped entry, an unplaced page, the seal on a reserve block, three seal
retargets, a die out of blocks, both data pages in flight and the second page
completing first.

Decisions
---------

The model and the RTL both follow these choices where the interface
specification leaves room.

* A retarget may go to any die with space, its own included, and it may use a
  reserve block. A first attempt never uses a reserve block. The interface
  specification reads as if the page goes back to the same die's next block,
  but the tests find pages by their headers, so the die is left open.
* On a failure the die abandons the block of the failed page only while its
  cursor is still in that block. When the failed page was the last of its
  block, the die has already moved on and the new block is kept. In the RTL
  this is the test "page index not zero".
* A failed program is allowed to read back intact. Such a copy is as good as
  the page itself, because a retarget sends the same payload again.
* Resume counts as "newest present" any generation with a decodable header,
  including a damaged copy left by a failed program.

What it found
-------------

Each variant below drops one rule of the design (constant ``VARIANT`` in the
model, 1 to 5). ``make model-dump`` runs them all and fails if any of them
passes.

======= ================================================ ===========================================
Variant Rule dropped                                     Failure found
======= ================================================ ===========================================
1       resume tries only the first seal copy            The seal's first program fails and leaves a
                                                         damaged copy with a decodable header, the
                                                         retarget completes. Resume reads the damaged
                                                         copy, falls back and loses a sealed dump.
2       a page may be retargeted a fourth time           The seal fails four times with damaged copies
                                                         and the fifth program completes. Four tries
                                                         read only damaged copies. Four seal tries are
                                                         enough only because a page is retargeted at
                                                         most three times.
3       the die keeps programming a block after a        Data page 0 fails and reads back erased, its
        failure                                          retarget lands on the next page of the same
                                                         block. The scan stops at the erased page and
                                                         never sees the good copy.
4       resume demands every page 0 to N-1               Data page 0 fails four times (placed = 0) and
                                                         page 1 is skipped for space. The seal, placed
                                                         on a reserve block, completes, and resume
                                                         falls back because page 0 has no good copy.
5       the seal is built once nothing is queued,        The seal is built while both data pages are
        with programs still in flight                    still programming.
======= ================================================ ===========================================

Two results follow for the rest of the design. Resume must use the seal's list
of pages never placed (words 1,416 onward) and require a matching copy only of
the pages placed, otherwise a dump that sealed correctly after a page failed
four times is thrown away. And a seal that ended with seal-failed can still be
chosen at resume when one of its failed programs reads back intact. This is
safe, because the gate held when the seal was built, so every page it lists
had completed.

No deadlock was found. With the pool of the model, failures retire dies,
use the reserve blocks and exhaust the space, and every path still ends in a
completed or failed seal.

Directed tests
--------------

The top-level test ``order_cases`` in ``make test`` runs the counterexamples
against the RTL. Each of its eight dumps (40 entries) has the generation
before it on flash as the fallback, and once the dump has ended the block is
reset and resumed. Every dump that seals is checked page by page against the
reference model, and every resume against the model's answer for the flash
contents.

#. The seal program fails once, leaving a damaged copy whose trailer decodes,
   and the retarget completes. Resume must pick the new generation.
#. The seal program fails three times with damaged copies and the fourth
   program completes. Resume must pick the new generation.
#. The seal program fails four times. The dump must end seal-failed with
   four ``PROG_FAIL`` events, and resume must fall back.
#. Data page 0 fails once and reads back erased. Resume must pick the new
   generation, which it finds only through the retargeted copy.
#. Data page 1 fails four times with damaged copies and is never placed. The
   dump must match the model with that page not placed, and resume must pick
   the new generation.
#. The pool is five blocks of four pages on one die, so pages are placed in
   issue order and data page 3 lands on the last page of the first block.
   It fails once there with a damaged copy. The die must go on in its next
   pool block, which the test checks by finding programs there after the
   failure, and resume must pass over the damaged copy and pick the new
   generation through the retargeted one.
#. The pool is one block of two pages on each of four dies, with four reserve
   blocks, and the dump has no journal or bitmap pages. The space rule lets
   five of the ten data pages through, so the entries of the other five are
   skipped for space. Data page 0 fails on page 0 of its block and on every
   retarget. Its first failure costs the die the other page of the block,
   which uses up the ordinary pool, so the seal must land on a reserve block.
   The test checks that it did, that resume picks the new generation, and
   that the seal copy in the manifest marks the entries of page 0 skipped.
#. Every flash status is held back from the fault until 20,000 cycles after
   the program of data page 6 has ended, and that program fails. The test
   checks that the failed status was among those held and waited at least
   that long, and that the seal was commanded only after the retarget of
   page 6 had completed. Resume must pick the new generation.

Dumps 6 to 8 stand for the decision on failures at the end of a block and
for variants 4 and 5. The seal gate itself is also checked in every
top-level test, where the testbench fails when a seal page reaches a channel
before every page it references has completed.

What the model leaves out
-------------------------

Journal, bitmap and tag pages are not modelled, since to fq they are data
pages without entries, and the seal gate waits for them as it waits for data
pages. Tag pages only add pages before the seal, so the page order the model
checks is unchanged. Repeat-dump chains are not modelled: a repeat dump's seal
also lists the data pages of the earlier links, which had all completed or
been given up before the earlier seal was built, so the gate holds for them
too, but the resume walk through the links is checked only by the top-level
tests ``repeat_cases`` and ``repeat_cut`` and the power-cut trials.
Generations older than the fallback, stale
pages in reused blocks, out-of-range headers and read errors other than those
a failed program leaves are not modelled either. The model has two data pages
because a third one takes the run past five minutes. The order between ckpt's
page check and fq's free count, the lanes, the channels and the cycle timing
of the RTL are outside it.

Running it
----------

``make model-dump`` generates the verifier with rumur, compiles it with
``cc -O2 -mcx16``, runs it and then runs the five variants. Output goes to
``$(BUILD)/model/``.

The figures are from one ``make model`` run:

==================== =================== =====================
Run                  States              Time (two threads)
==================== =================== =====================
design               1,187,030           34 s
variants 1 to 5      84 to 541,130       15 s or less each
==================== =================== =====================
