Formal proofs
=============

We prove the three invariants of the dump path, the lane turn of the DRAM
read port and the read table of the resume read path with SymbiYosys, each
on one unit at a small size. Every unit sits in a property wrapper
(``formal/psb_*_formal.sv``) that drives it with legal stimulus, keeps a
small reference model written from the interface specification, and checks
the unit's ports against it. The wrappers read the RTL as it is and change
none of it.

Every proof runs the smtbmc engine with yices, except ``fq-read-full``,
which runs it with bitwuzla (see below). A full proof is k-induction at
the depth given below. Induction needs the wrapper's state to be tied to the
unit's own queues and RAMs, so each wrapper also holds proof lemmas (the
``l_*`` properties) that name signals inside the unit. The lemmas are proven
together with the properties, so they add no assumption, but a renamed
register in the unit means the wrapper has to follow.

Each property exists twice in its wrapper. Under ``FORMAL`` it is a clocked
``assert property`` of one expression, which is the form Yosys proves. The
other branch holds the same rule as a concurrent SVA with implication, and
Verilator runs it in ``make formal-sim`` with random legal stimulus. The
read table wrapper has only the ``FORMAL`` form and no Verilator run.

Results
-------

Run times are wall-clock times of ``make formal`` on a loaded build host,
and the Yosys front end takes most of them.

================= ====================== ============= =========== ====== ======
Target            Unit and size          Engine        Kind        Time   Result
================= ====================== ============= =========== ====== ======
``fence-safety``  ``psb_fence``, 4 tags  smtbmc yices  full, k=4   11 s   pass
``fence-flow``    ``psb_fence``, 4 tags  smtbmc yices  full, k=14  124 s  pass
``fence-reset``   ``psb_fence``, 4 tags  smtbmc yices  BMC, 8      4 s    pass
``fence-cover``   ``psb_fence``, 4 tags  smtbmc yices  cover, 24   8 s    pass
``wcq-lists``     ``psb_wcq``, 4 entries smtbmc yices  full, k=4   138 s  pass
``wcq-cover``     ``psb_wcq``, 4 entries smtbmc yices  cover, 30   47 s   pass
``ckpt-seal``     ``psb_ckpt``, 64       smtbmc yices  full, k=4   5 s    pass
                  entries, 128 pages
``ckpt-cover``    ``psb_ckpt``, 64       smtbmc yices  cover, 40   59 s   pass
                  entries, 128 pages
``rdma-turn``     ``psb_rdma``, 2 lanes  smtbmc yices  full, k=8   3 s    pass
``rdma-cover``    ``psb_rdma``, 2 lanes  smtbmc yices  cover, 16   3 s    pass
``fq-read``       ``psb_fq_read``, 2     smtbmc yices  full, k=4   4 s    pass
                  channels, 2 decoders
``fq-read-dec1``  ``psb_fq_read``, 2     smtbmc yices  full, k=4   3 s    pass
                  channels, 1 decoder
``fq-read-full``  ``psb_fq_read``, 16    smtbmc        full, k=4   21 s   pass
                  channels, 2 decoders   bitwuzla
``fq-read-cover`` ``psb_fq_read``, 2     smtbmc yices  cover, 16   4 s    pass
                  channels, 2 decoders
================= ====================== ============= =========== ====== ======

The cover targets show that the stimulus rules leave the interesting cases
reachable, so a pass is not vacuous. They reach a granted and a refused
acknowledgment and a full completion queue in the fence, a refused insert,
the unlink of a middle entry, a three-entry walk and a release in wcq, a
seal after three pages in ckpt, in rdma a tie before the first read
after reset and a tie after a read of each lane, and in fq's read table the
cases listed in its section.

Fence (property 1)
------------------

``psb_fence`` has no size parameter. The wrapper limits the host tags to 4 of
the 1,024 and narrows the entry and host tag to 3 bits each, zero-extended at
the ports. The fence only carries those two fields, so a few bits show any
mix-up.

==================== ========================================================
Property             Rule
==================== ========================================================
``a_closed``         Once ``i_fault`` arrives while admission is open,
                     ``o_adm_ready`` is low from the third cycle on until an
                     ``i_unfence`` that comes without a fault.
``a_no_admission``   No admission handshake in that window.
``a_ack_owed``       No acknowledgment without an unacknowledged completion.
``a_ack_tag``        A watched completion, picked at random, gets its
                     acknowledgment in completion order with its own tag, so
                     each completion gets exactly one.
``a_ack_answer``     A completion that may be granted is acknowledged only
                     after its insert response has been taken.
``a_grant``          The acknowledgment is granted exactly when admission was
                     open at acceptance, the tag was in flight and the
                     response said ok.
``a_insert_owed``    Inserts are sent only for completions that may be
                     granted.
``a_insert_payload`` The insert carries the completion's entry, class and
                     host tag.
``a_bounded``        At most 6 completions wait for acknowledgment.
``a_flow``           With completions waiting, an acknowledgment is taken at
                     least every 10 cycles.
``a_reset_quiet``    Every host-side ready and valid is low while
                     ``i_rst_n`` is low.
==================== ========================================================

Together ``a_ack_tag``, ``a_bounded`` and ``a_flow`` give the liveness half
of "exactly one": a completion is acknowledged within 60 cycles.

The stimulus rules are these. Reset is held in the first cycle and may come
again at any cycle. ``i_fault`` and ``i_unfence`` are free, and when both
come in one cycle the reference keeps admission closed. Admissions,
completions and abandons hold their request until taken. wcq answers only
inserts it has taken, in order, no earlier than the next cycle, and holds a
stalled answer. ``a_flow`` alone also needs the host to take an
acknowledgment, and wcq to take an insert and to answer one, within 2
stalled cycles.

Write-cache lists (property 3)
------------------------------

``psb_wcq`` runs with ``ENTRIES = 4``, which is the smallest size where a
list has a middle entry. Requests name entries 0 to 7, so half of them are
out of range. The wrapper's reference keeps each entry's state and class and
applies every request when it is taken, flush events before an insert taken
in the same cycle.

==================== ========================================================
Property             Rule
==================== ========================================================
``a_counts``         While wcq is not busy, each class count equals the
                     number of entries the reference lists in that class.
``a_answer``         Each insert answer is ok exactly when the entry was free
                     in the reference.
``a_record_owed``    Records come only during a walk, at most the latched
                     count of them.
``a_record_class``   A record carries the walked class.
``a_record_listed``  A record names an entry listed in the walked class.
``a_record_once``    No entry is walked twice in one freeze.
``a_record_last``    ``last`` is set on the final record of the class and
                     nowhere else.
``a_all_walked``     At release, every listed entry of a walked class has
                     been walked.
==================== ========================================================

So every listed entry sits in exactly one list, its own class's, and the
counts match. The stimulus rules are these. Reset is held in the first cycle
and may come again later. Inserts, flush events and walks hold until taken.
A flush event never names an entry whose insert has been taken and not yet
answered, which the front end guarantees because it flushes only
acknowledged entries. The lists freeze only after ``o_ready``, with
``i_flush_hold`` high, wcq not busy, no insert offered and every answer
taken, as seq does at the freeze. While frozen, ``i_flush_hold`` stays high
and no insert is offered. Walks come one at a time while frozen, each class
at most once and only with a nonzero latched count. The lists are released
only with no walk under way. The response and record readies are free.

Checkpoint seal (property 2)
----------------------------

``psb_ckpt`` runs with ``ENTRIES = 64`` and ``MAX_PAGES = 128``. These are
the smallest values the RTL accepts, because an entry status word holds 32
entries and the seal needs at least two words, and the not-placed bitmap
needs more than one 64-bit word. The journal ring is at most 32 KiB and the
bitmap at most 16 KiB, taken while reset is held.

==================== ========================================================
Property             Rule
==================== ========================================================
``a_seal_pages``     When the seal job appears on ``o_job``, every data,
                     journal and bitmap job taken before it has had its
                     completion.
``a_seal_idle``      ``i_fq_idle`` was high in the cycle the seal job was
                     built.
``a_seal_ordered``   The seal job comes only after ``CK_SEAL``.
``a_seal_last``      No job follows the seal in the same dump.
``a_job_hold``       A job holds until taken.
``a_sequence``       Jobs are numbered 0 to N in issue order and the seal
                     carries N.
==================== ========================================================

Here the wrapper plays seq and fq itself, and free inputs only choose when
things happen. It sends ``CK_START``, distinct entry records,
``CK_DRAIN_END`` once the last record has been taken, ``CK_JOURNAL``, an
optional ``CK_JOURNAL_CUT`` before ``o_journal_done``, and ``CK_SEAL`` after
it. ``i_journal_stop`` rises with the cut and stays high until the next
``CK_START``, where seq raises it two cycles before the cut. The next
``CK_START`` waits for ``o_sealed`` or ``o_seal_failed``. The flash queue
holds up to two jobs, completes each one once in any order, and completes the
seal only after its payload has been streamed. ``i_fq_idle``,
``i_free_pages``, the placed flag and poison are free. Reset is held in the
first cycle and may come again at any cycle, and the configuration is taken
again while it is held.

DRAM lane turn
--------------

``psb_rdma`` runs with two lanes, a 256-bit port and ``ENTRIES = 2048``. The
turn logic has no size of its own, so two lanes are all it needs. A lane
*requests* while its burst request to the shared AR stage is up
(``lane_ar_valid``). A *choice* is a cycle out of reset with ARVALID low or
ARREADY high, and a *tie* is a choice with both lanes requesting. The AR
outputs are registered, so the read chosen in one cycle shows on ARVALID and
ARID in the next. The specification places a fresh choice in the cycle that
ARVALID rises, which is the same at the ports, because no port shows the
requests.

The wrapper remembers whether ARVALID has been high since reset and the
ARID it last showed. From these it names the lane whose turn it is: lane 0
while no read has gone out since reset, and otherwise the lane that did not
get the previous read.

==================== ========================================================
Property             Rule
==================== ========================================================
``a_turn``           A read that shows on AR in the cycle after a tie
                     carries the ARID of the lane whose turn it was.
``l_turn``           The arbiter's turn register equals the wrapper's turn
                     (proof lemma).
==================== ========================================================

Apart from the lemma, the lane requests are the only signals taken from
inside the unit, because the specification defines a tie by them and they
have no port. The stimulus
rules are these. Reset is held in the first cycle and may come again at any
cycle. A job offered to a lane holds until taken. DRAM beats, ARREADY, the
payload readies and the seal and tag inputs are free, because the turn must
hold whatever they do. The same rule is asserted as ``a_tie_turn`` at the end
of ``psb_rdma``, so every simulation with two lanes checks it too.

Resume read table
-----------------

``psb_fq_read`` keeps one place for each die. A resume request waits in its
die's place until the die has no read in flight and the channel takes the
command, and a stop (``i_read_drop``) clears every place except that of a
command already shown. The wrapper (``formal/tb_psb_fq_read_formal.sv``)
keeps a reference table from the ports alone. A place *holds* a read from
the request taken until its command is taken or a drop clears it, and a die
is *in flight* from its command taken until its status is taken. In a drop
cycle the reference keeps only the place of a command shown and not taken
in that cycle, and a request taken in a drop cycle is dropped at once.

We run ``CHANNELS = 2`` with the four dies of ``psb_pkg`` (8 places) and one
or two decoders, and once at the large build's 16 channels (64 places) with
two decoders.

======================= =====================================================
Property                Rule
======================= =====================================================
``a_request_free``      A request is taken only into a place that holds no
                        read.
``a_ready``             For a request naming a built channel,
                        ``o_rreq_ready`` is high exactly when the die's place
                        holds no read, from the second cycle out of reset.
``a_command_owed``      A command is shown only for a place that holds a
                        read.
``a_command_payload``   The command carries the request's block, page and
                        read-level offset, the read operation of its kind,
                        and the tag with the read bit set and the place
                        number.
``a_die_free``          A command is taken only for a die with no read in
                        flight.
``a_command_stable``    A command shown and not taken is shown again,
                        unchanged and on the same channel, in the next cycle.
``a_drop_shown``        In a drop cycle a command is shown only if it was
                        shown and not taken in the cycle before.
``l_places``            The unit's valid places are the held ones (proof
                        lemma).
``l_reading``           The unit's dies in flight are the reference's (proof
                        lemma).
``l_stored``            Each held place stores its request (proof lemma).
``l_loaded``            A loaded command belongs to a held place whose die
                        has no read in flight, and matches its request (proof
                        lemma).
``l_order``             Each channel's reader order and the loaded command
                        hold at most four reads, so the order FIFO never
                        overflows (proof lemma).
======================= =====================================================

``a_ready`` is what shows that nothing is lost. A place that was cleared
without its command or a drop would raise ``o_rreq_ready`` for a die whose
read the reference still holds, and a place that was not cleared would keep
it low for a free die. Together with ``a_command_owed``, which allows one
command per held read because the command clears the place, every request
taken leaves its place exactly once, by one command or by a drop. Note that
``a_drop_shown`` also gives the rule of at most one read command after the
fault pulse while ``i_read_drop`` stays high, because a command that is
taken leaves nothing shown for the next cycle.

The unit's own assertions in the plain form are read and proven in the same
run. These are ``a_request_channel``, ``a_request_free``,
``a_command_die_free``, ``a_command_held_place``, ``a_status_known``,
``a_place_once`` and ``a_place_commanded_once`` for each place,
``a_drop_no_load`` and the binding checks of each decoder.

The stimulus rules are these. Reset is held in the first cycle and may come
again at any cycle. A request names only a channel below ``CHANNELS``,
because resume leaves such scan list entries out and the place number would
wrap. A status names only a die with a read in flight, so each command gets
at most one. Everything else is free. A request may name a place that holds
a read and may be withdrawn, ``i_read_drop`` may rise and fall in any
cycle, and the channel beats, command ready and decoder readies follow no
read.

yosys-slang predefines ``SYNTHESIS``, which would hide the unit's
assertions, and it rejects the SVA of ``psb_fifo``. The sby file therefore
reads all sources as one unit and places a one-line ``formal_defines.sv``,
which undefines the macro, after ``psb_fifo.sv`` and before
``psb_fq_read.sv``. Keep that order when adding files.

The small sizes pass induction from k = 2 and run at k = 4. At 16 channels
yices 2.7.0 returns false counterexamples. Its traces show the one-hot pick
over the 64 places with two bits set, and a Yosys replay of the same trace
does not fail. A ten-line module reproduces it, with the same pick
expression on the AND of two 64-bit registers and its result checked for
one-hot. There yices gives ``x & (~x + 1)`` as ``64'hC000_0000_0000_0000``
for ``x`` of that value, and bitwuzla and z3 find no failure.
``fq-read-full`` therefore runs on bitwuzla, and the two small tasks also
pass on bitwuzla.

The cover task reaches four reads in flight on channel 0 with its four
places held again, a command waiting with all eight places held, a request
held for a die whose previous read is in flight, and, in a drop cycle, a
kept command with three places held, a dropped request and a command taken.

To check that the proof fails on a fault, we ran four changed copies of
``psb_fq_read.sv`` as a bounded check of depth 12 with two decoders: a
command that does not clear its place, a command that clears the place
picked in the same cycle instead of its own, a request kept during a drop,
and a drop that also clears the place of the command shown. Each one
failed within 7 cycles. With the unit's assertions left in,
``a_place_once`` or ``a_command_held_place`` failed together with our
lemmas or ``a_ready``, and with the lemmas and the unit's assertions taken
out, ``a_ready`` failed in the same cycle.

Fault found
-----------

``fence-reset`` showed that the fence's host readies, which are flops that
clear at the clock edge, stay high for the first cycle of a reset unless
they are gated. After reset, ``i_unfence`` in cycle 1 and ``i_rst_n`` low in
cycle 2 left ``o_cmp_ready`` and ``o_abn_ready`` high in cycle 2, and
``o_adm_ready`` too when admission was open. The readies are gated with
``i_rst_n`` for this reason, and the target passes.

What is not proven
------------------

The proofs hold only at the sizes above. We do not prove the entry status
half of property 3 in ckpt (one final status for every entry given a
record), the seal payload, the page CRCs or the journal arithmetic. In wcq
the stamps, the oldest-first order within a class, the host data and the
walk's progress are not checked. In the fence the events, ``o_tags``,
``o_busy`` and ``o_closed`` are not checked. In rdma only the turn is
proven, not when a lane requests, the burst addresses or the limit of 16
reads. In ``psb_fq_read`` only the read table is proven. We do not prove
that a held read is commanded eventually, which needs the channel to return
beats, or the round-robin order of commands, ``o_read_idle``, the decoder
input framing, the binding order, the codeword owners or the unit's
assertions outside the plain form. No proof shows that a dump seals
eventually. Each of these is left to the unit and top-level tests.

Running
-------

``make formal`` runs every target above, in parallel under ``-j``, and
prints one line each, and ``make formal-<target>`` runs one. ``make
formal-sim`` builds the four wrappers with their testbenches in Verilator
and runs two seeds each, which leaves out the read table wrapper. The rdma
testbench answers reads in order from a DRAM model and resets the unit every
2,000 cycles, offering both lanes a job at once after half of the resets,
and it fails unless it has seen a tie before the first read and ties after a
read of each lane. Logs and the sby work folders are placed in
``build/formal``.
