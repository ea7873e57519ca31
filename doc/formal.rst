Formal proofs
=============

We prove three properties of the dump path with SymbiYosys, each on one unit
at a small size. Every unit sits in a property wrapper (``formal/psb_*_formal.sv``)
that drives it with legal stimulus, keeps a small reference model written from
the interface specification, and checks the unit's ports against it. The
wrappers read the RTL as it is and change none of it.

Every proof runs the smtbmc engine with yices. A full proof is k-induction at
the depth given below. Induction needs the wrapper's state to be tied to the
unit's own queues and RAMs, so each wrapper also holds proof lemmas (the
``l_*`` properties) that name signals inside the unit. The lemmas are proven
together with the properties, so they add no assumption, but a renamed
register in the unit means the wrapper has to follow.

Each property exists twice in its wrapper. Under ``FORMAL`` it is a clocked
``assert property`` of one expression, which is the form Yosys proves. The
other branch holds the same rule as a concurrent SVA with implication, and
Verilator runs it in ``make formal-sim`` with random legal stimulus.

Results
-------

Run times are wall-clock times of ``make formal`` on the shared build host,
where the Yosys front end takes most of them.

================ ====================== ============= =========== ====== ======
Target           Unit and size          Engine        Kind        Time   Result
================ ====================== ============= =========== ====== ======
``fence-safety`` ``psb_fence``, 4 tags  smtbmc yices  full, k=4   8 s    pass
``fence-flow``   ``psb_fence``, 4 tags  smtbmc yices  full, k=14  94 s   pass
``fence-reset``  ``psb_fence``, 4 tags  smtbmc yices  BMC, 8      4 s    pass
``fence-cover``  ``psb_fence``, 4 tags  smtbmc yices  cover, 24   12 s   pass
``wcq-lists``    ``psb_wcq``, 4 entries smtbmc yices  full, k=4   91 s   pass
``wcq-cover``    ``psb_wcq``, 4 entries smtbmc yices  cover, 30   76 s   pass
``ckpt-seal``    ``psb_ckpt``, 64       smtbmc yices  full, k=4   4 s    pass
                 entries, 128 pages
``ckpt-cover``   ``psb_ckpt``, 64       smtbmc yices  cover, 40   19 s   pass
                 entries, 128 pages
================ ====================== ============= =========== ====== ======

The cover targets show that the stimulus rules leave the interesting cases
reachable, so a pass is not vacuous. They reach a granted and a refused
acknowledgment and a full completion queue in the fence, a refused insert,
the unlink of a middle entry, a three-entry walk and a release in wcq, and a
seal after three pages in ckpt.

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
it. The next ``CK_START`` waits for ``o_sealed`` or ``o_seal_failed``. The
flash queue holds up to two jobs, completes each one once in any order, and
completes the seal only after its payload has been streamed. ``i_fq_idle``,
``i_free_pages``, the placed flag and poison are free. Reset is held in the
first cycle and may come again at any cycle, and the configuration is taken
again while it is held.

Fault found
-----------

``fence-reset`` found that the fence's host readies, which are flops that
clear at the clock edge, stayed high for the first cycle of a reset. After
reset, ``i_unfence`` in cycle 1 and ``i_rst_n`` low in cycle 2 left
``o_cmp_ready`` and ``o_abn_ready`` high in cycle 2, and ``o_adm_ready`` too
when admission was open. The readies are now gated with ``i_rst_n``, and the
target passes.

What is not proven
------------------

The proofs hold only at the sizes above. We do not prove the entry status
half of property 3 in ckpt (one final status for every entry given a
record), the seal payload, the page CRCs or the journal arithmetic. In wcq
the stamps, the oldest-first order within a class, the host data and the
walk's progress are not checked. In the fence the events, ``o_tags``,
``o_busy`` and ``o_closed`` are not checked. No proof shows that a dump
seals eventually. Each of these is left to the unit and top-level tests.

Running
-------

``make formal`` runs every target above, in parallel under ``-j``, and
prints one line each, and ``make formal-<target>`` runs one. ``make
formal-sim`` builds the three wrappers with their testbenches in Verilator
and runs two seeds each. Logs and the sby work folders are placed in
``build/formal``.
