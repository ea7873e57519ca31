Write-cache queue (psb_wcq)
===========================

wcq keeps every acknowledged cache entry in a doubly linked list of its
class, oldest at the head, so the drain can stream a class in age order
without scanning the entry table. The lists live in four single-port RAMs
behind ``psb_ram_sp``. Per-class head, tail and count registers sit beside
them. Inserts from the fence and flush events from the front end share one
pipeline, and the drain walker follows a class from its head once the
sequencer has frozen the lists.

Tables
------

=============== ===================== ======================================
Table           Word                  Written by
=============== ===================== ======================================
next RAM        next entry (13 or 11  insert (old tail), flush done (previous
                bits)                 entry)
prev RAM        previous entry        insert (new entry), flush done (next
                                      entry)
state RAM       list state (free,     init sweep, every successful operation
                listed, in flush) and
                class, 4 bits
data RAM        host tag and stamp,   insert
                96 bits
head, tail      one entry per class   decide stage
count           0 to ``ENTRIES`` per  decide stage, shown on
                class                 ``o_class_count``
stamp           32-bit counter        decide stage of a successful insert
=============== ===================== ======================================

Only the state RAM is cleared after reset. A link is meaningful only
between two listed entries of one class. The head's previous link, the
tail's next link, the links of a free entry and the head and tail of an
empty class are stale, and nothing reads them as a value it uses. The
flush done of an entry leaves its own links as they were.

The next and previous links are in separate RAMs. A removal then reads
both links of the entry in one cycle and writes the next link of the
previous entry and the previous link of the next entry in a later cycle,
one write per RAM. With both links in one word and no write mask, each of
the two neighbours would need its own read-modify-write, five accesses on
one port. The state word is in its own RAM for the same reason, because a
flush event rewrites it without touching the host data.

Operations
----------

=============== ================ ==========================================
Operation       Succeeds when    Effect
=============== ================ ==========================================
insert          entry free       listed at the tail of its class with the
                                 next stamp, response ok = 1
flush start     listed           marked in flush, keeps its position
flush abort     in flush         back to listed, keeps its position
flush done      in flush         unlinked, count decremented, entry free
=============== ================ ==========================================

An operation that does not succeed changes nothing. A failed insert is
answered with ok = 0 (the fence logs it). A failed flush event, including
the unused op code 3, pulses ``EV_FLUSH_PROTOCOL`` one cycle after its
decide stage. An entry index at or above ``ENTRIES`` (possible in the small
build, where the port is 13 bits wide) always fails and never reaches a
RAM write.

The stamp starts at zero after reset and goes up by one for each
successful insert, so the stamps along any list increase from head to
tail.

Pipeline
--------

Each port has a one-request buffer. A port is ready when its buffer is
empty or is issuing in that cycle, so neither ready depends on a valid.
An operation issues from a buffer into stage 0 and then moves one stage a
cycle with no stall:

===== ========= =========================================================
Stage Name      Work
===== ========= =========================================================
0     read      read the state, next and prev words of the entry
1     capture   register the RAM outputs, taking stage 3's write data
                where stage 3 writes the same word (the bypass)
2     decide    check the state, pick head, tail and count of the class,
                update them and the stamp, push the insert response, build
                the RAM writes
3     write     write the state, next, prev and data RAMs
===== ========= =========================================================

An operation issues only when stages 0 and 2 are empty, so a read in stage
0 never meets a write in stage 3 and two operations are at least two
cycles apart. For example, with both buffers full, operations issue in
cycles 0, 2, 4 and so on. The operation issued in cycle 2 reads its words
in cycle 3 while the one from cycle 0 writes in cycle 4, so one write can
land between its read and its decide. The bypass covers exactly that
write. Head, tail and count are registers written at the end of decide,
so the next decide always sees them current.

Requests are applied in the order they were accepted. When both buffers
hold a request, the older one issues first, and a flush event accepted in
the same cycle as an insert goes first. This lets the front end reuse an
entry as soon as its flush done has been accepted, because the insert of
the reused entry can never pass that flush done. There is one exception.
An insert that waits for room in the response FIFO lets younger flush
events pass. No legal flush event can name an entry whose insert has not
been answered, so only a front end that breaks the protocol sees the
difference.

Insert responses leave through a two-deep FIFO. An insert issues only
when the FIFO has room for it and for every insert still in stages 0 to
2, so the push at decide never finds it full. A flush event never waits
for that room.

=================================== ====================================
Traffic, every ready high           Rate or latency
=================================== ====================================
flush events only                   one operation every 2 cycles
inserts and flush events mixed      one operation every 2 cycles
inserts only                        about one every 3 cycles, limited by
                                    the response FIFO
one insert on an idle pipeline      response valid 5 cycles after the
                                    insert handshake
=================================== ====================================

Every case is faster than the required one list operation every 4
cycles, including operations on neighbouring entries of one list.

Drain walk
----------

``o_walk_ready`` is high only when both buffers and every stage are empty
and no walk is running. The walker latches the class, its head and its
count at the handshake. It reads the next link and the data word of the
current entry, registers the record one cycle later and then steps to the
next link, so a record leaves every second cycle while ``i_rec_ready``
stays high. The first record is valid three cycles after the walk
handshake. ``last`` is set on the record that brings the latched count to
zero. A walk of an empty class ends at once with no record.

A walk lasts until its last record has been taken. No operation issues and
both request readies stay low until then. An insert accepted in the same
cycle as the walk waits in its buffer.

Reset, sweep and hold
---------------------

While ``i_rst_n`` is low, every ready and valid output and ``o_ready`` are
low. They are gated by the reset input itself, so this already holds in the
first cycle of reset. After reset the state RAM is cleared in ``ENTRIES``
cycles, one entry a cycle. ``o_ready`` rises in the cycle after the last
write, and until then every ready and valid output stays low. Counts, head,
tail and the stamp reset to zero. ``o_fl_ready`` is low whenever
``i_flush_hold`` is high. A flush event already buffered still completes.
``o_busy`` is high while a buffer, a stage or the response FIFO holds
anything.

Murphi model
------------

``model/wcq_pipeline.m`` models the pipeline above one clock cycle per rule
firing, with 3 entries and 2 classes as scalarsets. It carries every table
(state and class, next and prev links, head, tail and count per class), the
RAM read registers, the request buffer valid bits and their age order,
the four stages, the response FIFO occupancy and the walker with its record
register. Requests, walks and both readies are chosen freely every cycle.
A reference applies each operation atomically in decide order and keeps
the ideal lists.

Every field that is idle or stale is undefined, and reading an undefined
value is an error in Rumur. The model copies stale values where the
hardware moves them (a head's previous link into the capture register, for
example) but fails if one is ever compared, used as an address or written
into a list register that stays in use.

The model checks, in every state:

* the decision of every operation against the reference (insert ok, flush
  protocol errors),
* once stage 3 has written, that each class's head, tail and count and both
  link directions match the reference list, with undefined links at the
  ends,
* that every listed entry is in exactly one list, in the class its state
  word holds, and no free entry is in any list,
* that every record leaves in reference order with ``last`` on the final
  one,
* that no single-port RAM sees two accesses in one cycle, no operation runs
  during a walk, the response FIFO never overflows and an insert never
  passes an older flush event,
* deadlock freedom. A work measure (buffered requests, operations by stage,
  queued responses and walker progress) must drop in every cycle where
  both readies are high and nothing new is offered, which proves that every
  state drains in a bounded number of cycles.

It leaves out the host tags, stamps and data RAM (data only), the init
sweep (the model starts from the swept state), ``i_flush_hold`` (it only
gates ``o_fl_ready``, the same as not offering a flush event), entries out
of range, the event output and reset in mid-traffic. A buffered request's
payload is chosen when it issues, which covers any source because the
payload does nothing before that. As a consequence, the model cannot see
which entry a waiting request names, so the reuse of an entry right after
its flush done is covered by the testbench (case D8). The FIFO keeps only
its occupancy, because the ok bit is already checked at decide.

================================= ==========================================
Run                               Result
================================= ==========================================
command                           ``make model-wcq`` (rumur with 2 threads,
                                  ``cc -O2 -mcx16``)
states, rule firings              551,936 states, 5,007,812 firings
run time                          about 55 s to check plus 6 s to compile,
                                  2 minutes with the variants below
================================= ==========================================

What the model and the testbench found
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first version let operations issue again as soon as the walker had
captured its last record. An insert accepted in the same cycle as a walk
of its class then joined the list while that class's record marked
``last`` was still waiting for ``i_rec_ready``, so the record order no
longer matched the list. We now hold every operation until the last
record has been taken.

The unit testbench found two faults that the model could not show. The
readies came from registers, so they stayed high in the first cycle of
reset, and they are now gated by ``i_rst_n``. The buffers also took turns,
so an insert that reused an entry could issue before the flush done that
had freed it, and it was refused. They now issue in acceptance order.

We also removed one mechanism at a time from the model to confirm that
each is needed. The constant ``VARIANT`` in the model selects what is
removed (0 is the design). ``make model-wcq`` checks the design first and
then builds variants 1 to 5. Each of them must stop on a check of the model
within 300 s, and the target prints the message it stopped on. In our run
every variant was caught within 20 s:

======= =========================== =======================================
Variant Removed                     Failure
======= =========================== =======================================
1       state bypass                a second insert of an entry right after
                                    the first sees the entry still free and
                                    succeeds, so the decision differs from
                                    the reference
2       next bypass                 flush done of the head right after an
                                    insert behind it reads the stale next
                                    link and uses it as a write address,
                                    which Rumur stops as a read of an
                                    undefined value
3       prev bypass                 flush done of an entry right after the
                                    done of its predecessor reads a stale
                                    previous link and leaves the emptied
                                    class with a tail, so the lists no
                                    longer match the reference
4       the stage 2 check at issue  a read and a write meet on one RAM in
                                    one cycle
5       response FIFO room check    the response queue overflows while
                                    responses are held
none    walker read while a record  not caught, every check passes
        is taken
======= =========================== =======================================

The walker's read while a record is taken cannot be removed in a way that
fails. It only saves a cycle per record. Without it the walker waits for an
empty record register, so a record leaves every third cycle instead of every
second. The taken record still counts as progress in the work measure, and
the model does not check the record rate, so this variant passes and is not
part of ``make model-wcq``.

Directed cases
~~~~~~~~~~~~~~

These come from the counterexamples above and must run in the unit
testbench. "Back to back" means the second request is already waiting when
the first issues, so the two issue two cycles apart. Each case ends with a
walk of the class checked against the model.

.. list-table::
   :header-rows: 1
   :widths: 5 60 35

   * - ID
     - Sequence
     - Expected
   * - D1
     - Class 2 holds A. A walk of class 2 and an insert of B to class 2 are
       accepted in the same cycle, and ``i_rec_ready`` stays low for 10
       cycles.
     - One record A with last. No stage is busy while it waits, then B is
       listed.
   * - D2
     - Insert A, flush start A back to back.
     - The start succeeds.
   * - D3
     - A is alone in its class and in flush. Insert B to the class and flush
       done A back to back.
     - List is B, count 1.
   * - D4
     - List A B C, all in flush. Flush done B and flush done C back to back.
     - List is A, count 1.
   * - D5
     - List A B C, all in flush. Flush done B and flush done A back to back.
     - List is C, count 1.
   * - D6
     - One listed entry gets flush start, abort, start, done and abort back
       to back.
     - The last abort fails with ``EV_FLUSH_PROTOCOL`` and the entry is free.
   * - D7
     - The only entry of a class is removed and an insert to that class
       follows back to back.
     - List is the new entry, count 1.
   * - D8
     - List A B. Flush start B, flush done B, then an insert of B offered 0
       to 12 cycles after the flush done was accepted.
     - The insert succeeds every time and the list is A B.
   * - D9
     - Reset goes low while requests, a response and a record are waiting.
     - Every ready and valid output and ``o_ready`` are low from the first
       cycle of reset until the new sweep ends.
