Pasubio-PLP interface specification
===================================

This document defines what is seen at the ports of ``psb_top`` and between its
units, in enough detail to write a reference model and tests without reading
the RTL. Register addresses and fields are in ``registers.rst``, which is part
of this specification. Types and constants named here (``page_hdr_t``,
``PAGE_BEATS`` and so on) are defined in ``rtl/psb_pkg.sv``.

Builds
------

One source serves both builds. ``psb_top`` takes the build parameters and two
thin wrappers fix them.

============== ========= ========= ======================================
Parameter      Large     Small     Meaning
============== ========= ========= ======================================
``CHANNELS``   16        8         flash channels
``DIES``       4         4         dies per channel supported
``ENTRIES``    8,192     2,048     4 KiB write-cache entries
``AXI_DATA_W`` 256       128       DRAM read data width
``LANES``      2         1         encoder lanes
``DECODERS``   2         1         BCH decoders
``MAX_PAGES``  2,304     768       pages a dump can hold, seal included
============== ========= ========= ======================================

Clock and reset
---------------

There is one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. All inputs are synchronous to ``i_clk`` except the power-good
lines. In every cycle in which ``i_rst_n`` is low, the first one included,
every valid and ready output is low, and so are ``o_pready``, the request
outputs ``o_shed_req`` and ``o_quiesce_req``, ``o_cap_load`` and ``o_irq``.
After reset, wcq clears its entry table in a sweep of
``ENTRIES`` cycles. Until the sweep ends ``o_adm_ready``, ``o_cmp_ready``,
``o_abn_ready`` and ``o_fl_ready`` stay low and ARM is refused with status
``NOT_READY``. APB accesses are served from the first cycle after reset.
Of the four readies, only ``o_fl_ready`` rises when the sweep ends.
``o_cmp_ready`` and ``o_abn_ready`` stay low until the first accepted ARM
after reset, because the fence learns of the sweep's end only from that ARM,
and ``o_adm_ready`` follows admission (see Admission).

A reset is a full restart. The entry lists, tag tracker, pool cursors and
dump state are lost, and the block comes up in IDLE with power not yet
qualified good. Flash and DRAM contents are outside the block and survive.

The flash channel controllers must be reset with the block, because flash
statuses and read beats carry nothing that the block could match against
its own commands after a reset. A reset ends every flash operation in
flight. No status or read beat of a command sent before the reset arrives
after it, and a program cut by the reset leaves its page undefined.

The DRAM read path has a similar requirement. ARID is the lane number, so
after a reset the block issues its reads on the same IDs as before, and a
beat of a read from before the reset would be taken as data of the new one.
A reset of the block alone therefore requires the SoC either to reset the
interconnect's read path for the block together with it, or to deliver
every remaining beat of the reads issued before the reset (at most 16
reads) within ``ENTRIES`` cycles after the reset ends. Holding ``i_rst_n``
low until the reads have returned does not work, because ``o_axi_rready``
is low in reset and the beats cannot be taken. A reset also drops an
``o_axi_arvalid`` that was waiting for ARREADY, so the read address path
must be reset with the block whenever a read address can be pending.

The host front end must be reset with the block too, or treat every write
tag that has no acknowledgment yet as not admitted, because a reset drops a
waiting ``o_ack_valid`` and the tag tracker with it.

Port summary
------------

PMIC and power manager
~~~~~~~~~~~~~~~~~~~~~~

================ === ===== ====================================================
Port             Dir Width Meaning
================ === ===== ====================================================
``i_pwr_good``   in  2     power-good comparators, asynchronous, high is good
``i_vs_valid``   in  1     hold-up voltage sample strobe
``i_vs_data``    in  12    hold-up voltage sample, unsigned code
``o_cap_load``   out 1     capacitor health test load enable
``o_shed_req``   out 8     load-shed request per power domain
``i_shed_ack``   in  8     load-shed acknowledgment per domain
================ === ===== ====================================================

DRAM (AXI4 read master)
~~~~~~~~~~~~~~~~~~~~~~~

``o_axi_ar*`` and ``i_axi_r*`` follow AXI4 for reads only. ARID is the lane
number, ARLEN gives exactly one 1 KiB burst (63 at 128 bits, 31 at 256 bits),
ARSIZE is the full bus width and ARBURST is INCR. Every address is 1 KiB
aligned. Cache entry e is the 4 KiB at ``CACHE_BASE`` + 4,096 e, read as four
1 KiB bursts. At most 16 reads are outstanding at any time. ``o_axi_rready``
is high in every cycle outside reset. RRESP other than OKAY on any beat poisons
the cache slot (or journal or bitmap page) that the beat belongs to.

Each lane reads into its own 8 KiB buffer of eight 1 KiB units. A unit is
reserved when its read is issued and freed when the encoder has taken its
last word, so a lane has at most 8 reads outstanding (and the small build's
one lane at most 8 in all). A lane requests a read whenever, and only while,
its current page has a DRAM burst left to read and one of its units is free.
Tag pages and the seal read nothing from DRAM.

The lane of the next read is chosen in the cycle that ARVALID rises, or in
the cycle of a handshake when ARVALID stays high for a further read.
ARVALID, ARID and ARADDR then hold until ARREADY, and a lane that starts
requesting in the meantime waits for the following read.

If both lanes are requesting at a choice, the lane that did not get the
previous read wins. A reset gives the turn to lane 0, so a tie before any
read has been issued since the reset goes to lane 0. Every later tie follows
the previous read, even when it is the first tie after the reset. Say lane 0
alone asks after a reset and gets the first read. When both lanes ask at the
next choice, lane 1 wins.

For example, with both lanes on pages that still have at least 8 bursts to
read and ARREADY held low until both buffers are empty, ARVALID stays high
with one ARID. Once ARREADY rises and stays high, the reads alternate between
the lanes for 16 reads, starting with that ARID, which reserves both buffers.
After that the order follows the units as they are freed.

R beats whose RID has no read outstanding are dropped, with RREADY high as
always. They poison nothing and log no ``DRAM_ERROR``. Such beats can only
be left over from reads issued before a reset. The block issues no read
until a dump enters DRAIN, which is more than ``ENTRIES`` cycles after a
reset because ARM waits for the wcq sweep, so the old beats that the reset
requirement above allows are all dropped. A beat of a read from before the
reset that arrives after the block has issued a new read on the same ARID
is outside this specification.

Flash channels
~~~~~~~~~~~~~~

Each channel ``c`` has a command queue (``o_fc_cmd*``), a status queue
(``i_fc_sts*``), a program data stream (``o_fw_t*``) and a read data stream
(``i_fr_t*``). All four are valid/ready. A command is a ``flash_cmd_t``
(operation, die, block, page, 8-bit tag and read-level offset) and a status
is a ``flash_sts_t`` (tag, fail).

The read-level offset (``read_offset``) is 8 bits, signed, in the channel's
units. The channel applies it to that read only, and 0 reads at the default
level. Program commands carry 0. What a page returns at a given offset is up
to the flash and is not part of this specification.

======================= ============================================================
Operation               Channel behaviour
======================= ============================================================
``FOP_PROGRAM``         the page's 2,132 beats follow on ``o_fw`` of that channel, in
                        the order of the program commands, with ``o_fw_tlast`` on the
                        last beat. The die programs after the last beat and then
                        returns one status with the command's tag.
``FOP_READ_PAGE``       the die returns the stored 2,132 beats on ``i_fr``, tlast on
                        the last, then one status.
``FOP_READ_TRAILER``    the die returns beats 2,112 to 2,131 (the trailer codeword)
                        on ``i_fr``, tlast on the last, then one status.
======================= ============================================================

The block keeps at most one operation in flight per die. Pages within a block
are programmed strictly in increasing page order, each page at most once
between erases. An erased page reads as all ones. Read data on one channel
comes back in the order of that channel's read commands. A program status
with fail set means the page must be treated as not written. What a failed
page reads back as is undefined (the testbench models leave a decodable
trailer with a damaged payload, among other things).

The fail bit of a read status is ignored. The data that the read returned
decides.

Host front end
~~~~~~~~~~~~~~

================== === ===== =====================================================
Port               Dir Width Meaning
================== === ===== =====================================================
``i_adm_*``        in        admission request with a write tag (valid/ready)
``i_cmp_*``        in        completion: tag, cache entry, class, 64-bit host tag
``o_ack_*``        out       acknowledgment: tag and granted flag (valid/ready)
``i_abn_*``        in        front-end abandon of an admitted tag (valid/ready)
``i_fl_*``         in        flush event: operation and cache entry (valid/ready)
``o_quiesce_req``  out 1     asks the front end to stop its flush path
``i_quiesce_ack``  in  1     front end has stopped flushing
================== === ===== =====================================================

Firmware
~~~~~~~~

APB4 slave (``i_psel`` … ``o_pslverr``) with a 16-bit byte address and 32-bit
data, and a level interrupt ``o_irq``. See ``registers.rst``.

Power monitor
-------------

Each ``i_pwr_good`` line passes a two-flop synchronizer. A line is enabled by
``PG_ENABLE``. Power is *qualified good* when every enabled line has been
sampled high for ``DEBOUNCE_WINDOW + 1`` consecutive cycles, and a *fault* is
qualified when power is good and any enabled line has been sampled low for
``FAULT_WINDOW + 1`` consecutive cycles. A high sample restarts the low count
and a low sample restarts the high count. After reset power is not good, and
the first qualification raises ``PWR_OK`` without a return event. Every later
transition from fault to good is a *power return* (a bounce). A fault can only
be qualified while power is good, so a second dump needs a return in between.

Timing, with W the fault window: if the line goes low and stays low, and t0 is
the first rising edge of ``i_clk`` at which the synchronizer's first flop
captures the low level, the fault is qualified (``u_top.pwr_fault`` pulses for
one cycle) no later than edge t0 + W + 3, which is inside the required W + 4.
The route from the pin to that flop is held to one clock period in layout,
which is the cycle that the W + 4 target leaves.
A low pulse that the synchronizer samples low on at most W consecutive edges
is never qualified, so any glitch shorter than W cycles is ignored. The same
timing holds for the debounce window and power return. Zero windows are
refused by the registers.

Voltage samples are filtered by a median of the last five samples and then a
first-order IIR filter ``y <= y + ((x - y) >>> IIR_SHIFT)`` in signed
arithmetic with 12 integer bits (no fraction bits). The first median output
(after five samples) loads ``y`` directly. The energy estimate is

   ``E = (CAP_COEFF * (y*y - V_DROPOUT*V_DROPOUT)) >> 8``

in unsigned arithmetic, and zero when ``y <= V_DROPOUT``. It is valid once the
filter has been loaded. While no sample arrives the estimate holds its value.
``STALE`` sets, and a stale event is logged, in the cycle after
``STALE_TIMEOUT`` consecutive cycles without a strobe, counted from reset
until the first sample. The next sample clears it. The latency from a sample
to the estimate is at most 8 cycles.

Capacitor health test
~~~~~~~~~~~~~~~~~~~~~

The hold-up capacitors lose capacitance as they age, so the power monitor
measures it now and then. It takes a voltage reading, draws a programmed
current from the bank for a programmed time through the PMIC's test load
(``o_cap_load`` high), takes a second reading after the voltage has settled,
and estimates ``C = I t / dV``. Firmware reads the result in ``HEALTH_CAP``
and decides what to do with it. The test never changes ``CAP_COEFF``, and the
energy estimate simply follows the bank voltage, which dips while the test
draws on it.

We take both readings from the median-of-five output, not from the IIR
filter. Let ``m(c)`` be the median of the five latest samples strobed in
cycle c - 3 or earlier, which is the value the filter takes in. The median
follows a step in the voltage after three samples. The filter would need
many more, and because its shift truncates, it can stay up to
``2^IIR_SHIFT - 1`` codes below a level that it approaches from below, which
would bias ``dV``. The filter's lag therefore plays no part in the test, and
only the median's three samples have to be waited out (see ``HEALTH_SETTLE``
below).

Sequence
^^^^^^^^

Let S be the first cycle of a test, P = ``HEALTH_PULSE`` and T =
``HEALTH_SETTLE``, and let ``E2 = S + max(P + T, 1)``.

#. The first reading is ``V1 = m(S - 1)``.
#. ``o_cap_load`` is high in cycles S to S + P - 1, exactly P cycles. With
   P = 0 it stays low and the test runs on without a load.
#. The second reading is ``V2 = m(E2 - 1)``, taken T cycles after the load
   drops.
#. With ``dV = V1 - V2``, a test with ``dV <= 0`` is discarded in cycle
   E2 + 1. Otherwise a restoring divider (one quotient bit a cycle) computes
   the quotient below, and the result is given in cycle E2 + 18.

``HEALTH_BUSY`` in ``STATUS`` (``u_top.health_busy``) is high from cycle S
to the cycle before the result. ``HEALTH_PULSE``, ``HEALTH_SETTLE``,
``HEALTH_CURRENT``, ``CAP_MIN``, ``CAP_MAX`` and ``CAP_ALARM`` are taken as
they stand in cycle S - 1. A write in IDLE during a test applies to the next
one.

Result
^^^^^^

The capacitance is

   ``Q = floor(HEALTH_CURRENT * HEALTH_PULSE / dV)``

computed exactly, with a 32-bit product and the quotient truncated. Its unit
is the current code of ``HEALTH_CURRENT`` times one clock cycle per voltage
sample code. How the current code maps to amperes is set by the PMIC's test
load and is firmware's business.

============= ================================================ ======================== ================
Outcome       Condition                                        Events                   ``HEALTH_CAP``
============= ================================================ ======================== ================
kept          ``dV > 0``, ``Q <= 0xFFFF`` and                  ``HEALTH_DONE`` (21),    [15:0] = Q,
              ``CAP_MIN <= Q <= CAP_MAX``                      and ``HEALTH_ALARM``     [31] set
                                                               (23) when
                                                               ``Q < CAP_ALARM``
discarded     ``dV <= 0``, or Q above 0xFFFF, below            ``HEALTH_DISCARD`` (22)  unchanged
              ``CAP_MIN`` or above ``CAP_MAX``
aborted       see below                                        none                     unchanged
============= ================================================ ======================== ================

The events pulse in the result cycle, and ``HEALTH_CAP`` shows the new value
from the next cycle. Firmware can enable ``HEALTH_ALARM`` as an interrupt
to hear about an ageing bank. ``EVENT_COUNT21`` and ``EVENT_COUNT22`` count
the tests that ran to the end, and an aborted test is counted as neither.

To check the result, a testbench models the bank as a capacitance C in the
same units: each cycle in which ``o_cap_load`` is high lowers the bank by
``HEALTH_CURRENT / C`` codes, so the pulse lowers it by
``x = HEALTH_CURRENT * P / C`` codes. The samples are the bank voltage
quantized to codes, and the model expects the formula above applied to the
two medians. For example, a flat level of 3,000 codes, ``HEALTH_CURRENT`` =
256, P = 256 and C = 1,024 give x = 64, ``V2`` = 2,936 and ``HEALTH_CAP`` =
65,536 / 64 = 1,024. When the model truncates (or rounds) both readings to
codes the same way, ``dV`` is within one code of x, so for x > 1 a kept
result differs from C by at most ``C / (x - 1) + 1``.

The second reading sees the bank after the pulse only if three samples are
strobed in cycles S + P to E2 - 4. With a sample every p cycles this needs
``HEALTH_SETTLE >= 3p + 3``, and the reset value 64 covers p up to 20. The
bank must not be recharged until T cycles after ``o_cap_load`` falls (a
PMIC holds its charger off for the test). Firmware also sizes the pulse so
that the droop stays clear of the power-good thresholds. A fault that the
test brings on is qualified and handled like any other, and it ends the
test.

Scheduling
^^^^^^^^^^

The test is *allowed* in a cycle when all of these hold:

* the mode is IDLE or ARMED,
* power is qualified good (``PWR_OK``) and no fault is being qualified,
* the filter has been loaded (from the fourth cycle after the fifth sample
  since reset), and ``STALE`` is low.

A test starts after ``HEALTH_INTERVAL`` consecutive cycles in which it was
allowed and no test was running, so S is the cycle after the last of them.
The count restarts when a cycle is not allowed and when a test starts, so
the next test starts ``HEALTH_INTERVAL`` cycles after the result cycle. A
``HEALTH_INTERVAL`` of zero starts no test and holds the count at its start,
and a test already running finishes. A new nonzero interval applies to the
count already reached, and a count already at or past it starts a test in
the next cycle.

From FENCE to SEALED the bank's charge belongs to the dump, so no test runs.
RESUME is the one firmware command that runs for long, and it is left out
as well: the scan usually runs right after power-up while the PMIC may
still be charging the bank, which would spoil ``dV``. The other commands
need no interlock. ARM checks power good, the configuration and the pool,
none of which the test changes, and a test keeps running when an accepted
ARM takes the mode from IDLE to ARMED. RELEASE is given only in SEALED,
where no test runs. A command write and its one-cycle evaluation
(``CMD_STATUS.BUSY``) neither hold off nor end a test.

Aborts
^^^^^^

A test ends at once, with no event and no result, when:

* a fault is qualified. ``o_cap_load`` is low in the cycle in which
  ``u_top.pwr_fault`` pulses and after it.
* the test stops being allowed for another reason (the mode in
  ``u_top.mode`` leaves IDLE and ARMED, or ``STALE`` sets). If cycle c is
  the first such cycle, ``o_cap_load`` is low from cycle c + 1.
* ``i_rst_n`` is low. ``o_cap_load`` is low from the first cycle of reset,
  and reset clears ``HEALTH_CAP`` and its valid bit.

``HEALTH_BUSY`` falls together with ``o_cap_load``, and a result still in
the divider is dropped. The test only reads the fault qualifier, so the
qualification bound (edge t0 + W + 3) and the fence's closing within 3
cycles of the fault pulse hold with the test running.

Modes
-----

``MODE`` in the status register shows the sequencer's mode (``mode_e``).

=========== =========================================== ==========
Mode        Entered by                                  Admission
=========== =========================================== ==========
IDLE        reset, RELEASE, end of RESUME, power        closed
            return before DRAIN of a repeat dump
            started in IDLE
RESUME      RESUME command in IDLE                      closed
ARMED       ARM command in IDLE, power return before    open
            DRAIN of a first dump
FENCE       qualified fault in ARMED                    closed
SHED        fence closed, or a fault that starts a      closed
            repeat dump
QUIESCE     shed acknowledged or shed budget expired    closed
DRAIN       quiesce done and lists frozen               closed
JOURNAL     every class walked                          closed
SEAL        journal, bitmap and tag pages issued        closed
SEALED      seal page completed or could not be placed, closed
            power return before DRAIN of a repeat dump
            started in SEALED
=========== =========================================== ==========

Commands
~~~~~~~~

Firmware writes a command to the ``CMD`` register. The result appears in
``CMD_STATUS``. A refused command changes nothing and logs a refused-command
event. ARM is decided on the registers and the pool window as every
transfer before the ``CMD`` write left them, even when that write follows
the last of them at once. The pool total behind ``POOL_OK`` follows a write
of ``CHAN_ENABLE``, ``DIES``, ``PAGES_PER_BLOCK``, ``BITMAP_LEN`` or the
pool window within 6 cycles of the cycle in which that write's transfer
ends, and an ARM waits for it with
``CMD_STATUS.BUSY`` set. The mode, the wcq sweep and the power state are
those of the cycle in which the ARM is decided, so a fault qualified while
an ARM waits is handled first and the ARM is then refused with
``POWER_NOT_OK``.

=========== ================================================================
Command     Accepted when
=========== ================================================================
ARM         mode IDLE, power qualified good, wcq sweep done, configuration
            valid (``CFG_OK``) with ``GENERATION`` above both
            ``DUMP_GENERATION`` and ``RESUME_NEWEST``, and the block pool
            valid (``POOL_OK``).
            Refusals, in this order of checks: ``BAD_MODE``, ``NOT_READY``,
            ``POWER_NOT_OK``, ``BAD_CONFIG``, ``EMPTY_POOL``. An accepted ARM
            resets the pool cursors to the start of each die's pool list,
            clears the repeat-dump state and opens admission.
RELEASE     mode SEALED. The block returns to IDLE with the entry lists
            intact, drops the shed and quiesce requests, and resumes taking
            flush events.
RESUME      mode IDLE. The scan starts and the mode returns to IDLE when it
            ends.
=========== ================================================================

Dump sequence
~~~~~~~~~~~~~

A qualified fault in ARMED closes admission and enters FENCE. The sequencer
waits for the fence to report closed and enters SHED, where ``o_shed_req`` is
raised for the domains in ``SHED_MASK``. SHED ends when every requested domain
has acknowledged or its budget runs out (see Phase budgets below). QUIESCE
raises ``o_quiesce_req`` and ends when ``i_quiesce_ack`` is high or its budget
runs out, and then waits, without a budget, for the fence's completion
pipeline and wcq's pipeline to empty. The lists are then frozen: the class
counts are latched, the checkpoint unit clears its entry status, snapshots the
journal and bitmap ranges and resets its page numbering. The mode enters
DRAIN. A repeat dump freezes the same way except that it keeps the inherited
entry codes and numbers its pages on from D (see Repeat dump).

A qualified power return in FENCE, SHED or QUIESCE aborts the sequence, up
to the last cycle before the mode enters DRAIN (the freeze included). A
first dump drops its shed and quiesce requests, reopens admission and
returns to ARMED. A repeat dump returns to the mode it started from (see
Repeat dump). If the return is qualified in the freeze cycle itself, the
abort wins, and whether a ``REPEAT_REFUSED`` or ``JOURNAL_TRUNC`` decided in
that cycle is logged is free.

A dump aborted before DRAIN, or a repeat dump refused, does not count as a
dump. The chain, the repeat-dump trigger, the link limit,
``STATUS.INCOMPLETE`` and ``SEAL_FAILED`` keep describing the last dump that
entered DRAIN, and so does every ``DUMP_`` register (``DUMP_GENERATION`` and
``DUMP_LINKS`` included). These registers change only while a dump is in
DRAIN, JOURNAL or SEAL, so after an abort or a refusal they read as they did
before the fault, and after an aborted repeat dump they still show the chain.

From DRAIN onward a return is only logged, and the dump is always sealed
(commit-once). ``o_shed_req`` and ``o_quiesce_req`` stay high until RELEASE.
Requests and acknowledgments are levels: a domain may drop its acknowledgment
only after its request drops.

DRAIN walks the classes in order 0, 1, 2, 3. Each class's entries come out in
acknowledgment order (oldest first). Every entry is marked *dump* or *skip*
by the energy rule below and passed to the checkpoint unit. JOURNAL issues
the journal, bitmap and tag pages, in that order. SEAL waits until every page issued so far has
completed and then writes the seal page. The mode enters SEALED when the seal
page completes (seal interrupt) or when it cannot be placed (seal-failed
status and interrupt).

Phase budgets
~~~~~~~~~~~~~

SHED, QUIESCE, DRAIN, JOURNAL and SEAL each have a budget of B cycles
(``SHED_BUDGET`` to ``SEAL_BUDGET``), and FENCE has none. We number the cycles
of a phase from 0, the first cycle in which ``STATUS.MODE`` shows it, which is
also the first cycle of ``o_shed_req`` in SHED and of ``o_quiesce_req`` in
QUIESCE. The budget *expires* in cycle B. A phase that ends on its own in
cycle B or earlier logs no time-out, and neither does one that a power return
aborts before cycle B. Otherwise its time-out event pulses in cycle B + 1,
once, and the phase goes on as the table says. A return that aborts SHED or
QUIESCE in cycle B leaves the time-out logged with the mode the abort returns
to, as for every sequencer event decided in the abort cycle (see Event log in
the register map). A phase *ends on its own* in the cycle that decides its
end, and QUIESCE in the cycle that ends its wait for the acknowledgment:

========= ================================== ==================================================
Phase     Ends on its own in the cycle       At the expiry
========= ================================== ==================================================
SHED      in which every requested domain's  SHED ends in cycle B, so ``SHED_TIMEOUT`` pulses in
          ``i_shed_ack`` is high             the first cycle of QUIESCE and logs QUIESCE
QUIESCE   in which ``i_quiesce_ack`` is high the wait for the acknowledgment ends in cycle B and
                                             ``QUIESCE_TIMEOUT`` logs QUIESCE. The wait for the
                                             pipelines that follows has no budget
DRAIN     that is its last one               every entry decided from cycle B + 1 on is
                                             skipped unless it is inherited, with a class
                                             cut at the first of them unless the dump was
                                             cut before, and ``DRAIN_TIMEOUT`` logs DRAIN
JOURNAL   that is its last one               no journal page is issued from cycle B on. The
                                             bitmap and tag pages still are, and
                                             ``JOURNAL_TIMEOUT`` logs JOURNAL
SEAL      that is its last one               nothing changes, and ``SEAL_TIMEOUT`` logs SEAL
========= ================================== ==================================================

For example, with ``SHED_BUDGET`` = 300 and SHED showing from cycle 1,000, an
acknowledgment that completes the requested set in cycle 1,300 ends SHED
without a time-out, and QUIESCE starts in cycle 1,301. If the last
acknowledgment comes in cycle 1,301 instead, ``SHED_TIMEOUT`` pulses in
1,301 with the mode already QUIESCE. DRAIN skips for its budget only from
cycle B + 1, once it is known not to have ended in cycle B, so a DRAIN whose
last cycle is cycle B logs no time-out and skips nothing. One that lasts a
cycle longer logs ``DRAIN_TIMEOUT`` in its last cycle, even when the walk
had already passed every entry. Which entry is the first one decided in
cycle B + 1 depends on the record pipeline, so tests read the cut from the
seal.

A JOURNAL budget that expires while journal pages are still to be issued
cuts the journal. No journal, bitmap or tag page is issued in cycle B, and
no journal page after it. The journal is marked truncated, and unless an
earlier cause had already truncated it, ``JOURNAL_TRUNC`` pulses in cycle
B + 1 together with ``JOURNAL_TIMEOUT``, so the log holds the time-out first,
both with the same timestamp. Both carry ``DUMP_PAGES`` of cycle B + 1. Once
the data pages have all been issued, which takes only the first few cycles
of JOURNAL, that is the sequence number that the dump's first bitmap or tag
page gets (9 in a first dump of 4 data pages and 5 journal pages). When
every journal page had been issued before cycle B and only bitmap or tag
pages remained, the time-out is still logged, but the journal is complete,
nothing is marked truncated and no ``JOURNAL_TRUNC`` is logged.

Energy rule
~~~~~~~~~~~

With ``e = ENERGY_PER_ENTRY`` the reserve is
``R = ENERGY_RESERVE + 4 * TAG_PAGES * e``, so the tag pages are charged
like full data pages and ``ENERGY_RESERVE`` covers the journal, bitmap and
seal pages. At DRAIN start the sequencer loads the running budget
``B = max(E - R, 0)`` once, from the estimate at that cycle. Entries are
decided one at a time in drain order. With ``F`` the energy of entries
marked dump whose pages have not completed, an entry is dumped when
``B >= e`` and ``E_now - R - F >= e``
(computed without wrap, negative meaning fail) and no earlier entry of this
dump was skipped for energy and the entry is not decided after the DRAIN
budget has run out (from cycle ``DRAIN_BUDGET`` + 1 of DRAIN, see Phase
budgets). A dumped entry subtracts ``e`` from ``B`` and adds ``e`` to ``F``.
The first entry that fails cuts the dump (class-cut event): it and every
later entry, in its class and all later classes, are marked skip.
``ENERGY_PER_ENTRY = 0`` disables the energy checks, so every entry is dumped
whatever the estimate, and only the DRAIN budget can still skip one. If the
estimate is not valid at DRAIN start, ``B`` is zero. R, B and F are computed
wide enough never to wrap (48 bits signed).

Repeat dump
~~~~~~~~~~~

A dump is *incomplete* when its seal records a skipped entry or a truncated
journal, when one of its own pages (sequence number D or above, see below)
could not be placed, or when the seal itself failed. Not-placed pages
carried over from earlier links do not count. A fault qualified in SEALED or
IDLE after an incomplete dump, and before the chain ends, starts a repeat
dump: the sequence runs from SHED with generation ``previous + 1``,
continuing in the pool space left (the pool and reserve cursors carry on,
only ARM resets them). A fault qualified in DRAIN, JOURNAL, SEAL or RESUME
is remembered, and a qualified power return forgets it. When the mode then
enters SEALED or IDLE, a remembered fault starts the repeat dump as if it
had been qualified in that cycle. A fault in SEALED or IDLE after a complete
dump starts nothing.

The chain ends, and no repeat dump can start until the next ARM, on any of
these:

* a reset or an accepted ARM,
* an accepted write to a configuration register other than
  ``JOURNAL_START``, ``JOURNAL_END`` and ``JOURNAL_FULL``, or to the pool
  window, because firmware is then preparing the next dump and may erase the
  chain's blocks,
* a fault after a dump whose seal was not placed while an earlier dump of
  the chain has a placed seal. Resume falls back by one generation only, so
  a further dump that was cut off could hide that seal. The fault logs
  ``REPEAT_REFUSED``.

Firmware keeps every block of the chain until the chain ends.

A repeat dump holds off flush events (``o_fl_ready`` low) from its fault
until the mode is IDLE again, as FENCE does. A power return before DRAIN
aborts it back to the mode it started from, with admission still closed, and
the generation is not used. An abort to IDLE drops ``o_shed_req`` and
``o_quiesce_req`` and takes flush events again, and an abort to SEALED
keeps both requests high until RELEASE.

A repeat dump never writes an entry again that the dump before it holds.
It extends that dump instead, so the data of both generations stays part of
one result and a repeat dump with little energy left cannot displace a more
complete one. We call the dumps since the last ARM a *chain*, and the seal of
each dump in it describes the whole chain up to that dump:

* *Inheritance.* At the freeze of a repeat dump every entry that the
  previous dump's final codes (as its seal lists them, or would have listed
  them when the seal was not placed) mark persisted or poisoned is
  *inherited*. When the drain walks an inherited entry it keeps that status,
  takes no page slot, is not charged by the energy rule and never cuts the
  class, also after a class cut, a space cut or the DRAIN budget expiry.
  Entries that the previous dump marks skipped are decided by the energy
  rule as usual. Inherited entries that are no longer listed at this freeze
  (their flush finished in IDLE) get status 0.
* *Numbering.* Let D be the number of data page sequence numbers of the
  previous dump, that is the sequence number of its first journal, bitmap,
  tag or seal page. The previous dump's data pages 0 to D - 1 stay part of
  the chain with their generations and CRCs, and the repeat dump numbers its
  own pages from D on. The previous dump's journal, bitmap, tag and seal
  pages are not part of the chain, because the repeat dump writes its own
  journal, bitmap and tag pages from the state at its own freeze (flush done
  events in IDLE may have added journal records).
* *Links.* The seal lists the chain as up to ``CHAIN_LINKS`` = 4 links, each
  the first sequence number and the generation of one dump. Link 0 starts at
  0 with the generation of the first dump after ARM, unless a later dump
  replaces it by the rule below. The sealing dump's own
  link starts at its D. When the previous link has no sequence numbers
  (its first sequence number equals D because its dump issued no data page)
  the new link replaces it, so first sequence numbers strictly increase. A
  link whose data pages were all not placed keeps its sequence numbers. Page s belongs to the last link whose first
  sequence number is at most s, and its trailer carries that link's
  generation.
* *Limit.* A repeat dump that would need a fifth link does not start. The
  fault then only logs ``REPEAT_REFUSED``, and the chain stays as sealed.
* *Generation.* Link generations must increase, so a repeat dump never
  wraps its generation. Every repeat dump takes a generation, also when its
  link replaces the previous one. When the previous dump's generation
  (``DUMP_GENERATION``) is 0xFFFFFFFF, the fault starts no dump and only
  logs ``REPEAT_REFUSED``, as at the limit, and the chain stays as sealed.
  For example, ARM with ``GENERATION`` = 0xFFFFFFFE and an energy cut give
  an incomplete dump 0xFFFFFFFE. The next fault starts repeat dump
  0xFFFFFFFF, and if that one is incomplete too, the fault after it is
  refused.
* *Room.* At the freeze of a repeat dump, with J, B and T its journal,
  bitmap and tag pages, the dump goes on into DRAIN only when the ordinary
  pool pages left cover J + B + T + 1 and D + J + B + T + 1 is at most
  ``MAX_PAGES``. Otherwise it logs ``REPEAT_REFUSED``, writes nothing and
  returns to the mode it started from as after an abort, and the chain stays
  as sealed.

Every other rule of a dump holds unchanged for a repeat dump. A fault
during the repeat dump's DRAIN, JOURNAL or SEAL is remembered as above. The
``DUMP_`` count registers show the whole chain, as the seal's counts do. The
previous dump's data pages had all completed or been given up before its
seal was written, so the no-seal-before-completion rule holds for the
inherited pages.

For example, dump G persists entries 0 to 899 in data pages 0 to 224,
skips entries 900 to 1,999 for energy and seals with N = 260. Power returns
and a second fault starts dump G + 1 with D = 225. Entries 0 to 899 are
inherited, G + 1 dumps entries 900 to 1,299 in pages 225 to 324 before its
own energy cut, then writes its journal, bitmap and tag pages from 325 on,
and its seal lists two links, (0, G) and (225, G + 1). Resume takes G + 1
and reports pages 0 to 224 from G and the rest from G + 1. A third fault
starts G + 2 with D = 325 and three links.

Host interface and the fence
----------------------------

Admission
~~~~~~~~~

``o_adm_ready`` is high only while admission is open (ARMED, fence not
closed, sweep done). An admission moves its tag into the in-flight set. An
admission naming a tag that is already in flight is taken and logged as a
host protocol error, and the tag stays in flight once.

The fence closes within 3 cycles of the qualified fault: ``o_adm_ready`` is
low from the third cycle after ``u_top.pwr_fault`` pulses at the latest
(required 8). No admission is accepted after that until admission reopens.

Completion and acknowledgment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion names a tag, a cache entry, a class and a host tag. Every
accepted completion is answered by exactly one acknowledgment with the same
tag, in completion order, and frees its tag whatever the answer. The answer
is *granted* only when all of these hold:

* admission was open in the cycle the completion was accepted,
* the tag was in flight,
* the entry was free in wcq (not listed) when the insert was applied.

Otherwise it is *refused*. A host protocol error is logged when the tag was
not in flight, or when the entry was not free at the insert. A completion
accepted while admission is closed is never inserted, so its entry is not
looked up, and it logs an error only when its tag was not in flight. A granted
acknowledgment is issued only after the entry has been inserted at the tail
of its class list with the next acknowledgment stamp. Completions are still
accepted after the fence closes, so that their tags are freed, and all of
them are refused. Completions accepted before the fence closed complete their
insert and may be granted after it.

An abandon frees an in-flight tag without an acknowledgment. An abandon of a
tag not in flight is logged as a host protocol error. ``TAGS_IN_FLIGHT``
shows the in-flight count.

Same-cycle cases: a completion accepted in the same cycle as the qualified
fault pulse is treated as accepted while open. An admission and a completion
of the same tag in the same cycle: the completion sees the tag as not in
flight (refused) and the admission then puts it in flight.

Stamps
~~~~~~

wcq's stamp counter starts at zero at reset and increases by one for every
granted insert, never otherwise. The stamp travels with the entry into the
page header, so firmware can order two copies of one host tag.

Flush events
~~~~~~~~~~~~

================ ======================================================
Event            Effect on the entry
================ ======================================================
``FLUSH_START``  listed, not in flush: marked in flush, stays listed
``FLUSH_DONE``   in flush: removed from its list, entry free
``FLUSH_ABORT``  in flush: back to listed, keeps its list position
================ ======================================================

Any other combination, and any entry index at or above ``ENTRIES``, changes
nothing and logs a flush protocol error. A completion naming an entry at or
above ``ENTRIES`` is refused as not free.
From the fault (mode FENCE) until the mode returns to ARMED (abort) or IDLE
(RELEASE), ``o_fl_ready`` is low and flush events wait. This keeps every
entry that was listed at the fault listed and dumped, and it keeps the front
end from reusing an entry whose flush finished after the fault, because an
entry may be reused only once its flush done has been accepted. The quiesce
acknowledgment must not wait for a pending flush event.

Pages
-----

A dump is a sequence of pages numbered 0 to N in issue order: data pages,
then journal pages, bitmap pages and tag pages, and the seal last with
number N. A repeat dump starts its numbering after the data pages that it
inherits (see Repeat dump). Each
page is 2,132 beats: 16 chunk codewords (128 payload beats and 4 parity beats
each) and a 20-beat trailer codeword (16 header words and 4 parity beats).

Bit and byte order
~~~~~~~~~~~~~~~~~~

Byte b of a 64-bit beat is bits [8b+7:8b]. A codeword is streamed message
first, then the 224 parity bits, then 32 zero pad bits. Stream bit s is beat
s/64, bit s%64, and is the coefficient of x^(n-1-s) in the codeword
polynomial of length n (8,416 for a chunk, 1,248 for the trailer). The code
is the narrow-sense binary BCH code over GF(2^14) with field polynomial
x^14 + x^10 + x^6 + x + 1, alpha = x and t = 16, shortened, systematic. The
CRC is CRC-32C (Castagnoli, reflected, initial and final XOR 0xFFFFFFFF) over
bytes in stream order.

Header
~~~~~~

=========== ============================================ =====================
Word        bits [31:0]                                  bits [63:32]
=========== ============================================ =====================
W0          ``PAGE_MAGIC`` 0x504C5053                    generation
W1          [11:0] sequence number, [23:16] page type,   zero
            [27:24] slot valid, [31:28] slot poison
W2          offset                                       valid length
W3 + 2s     host tag of slot s, low half                 high half
W4 + 2s     entry index of slot s                        stamp of slot s
W11 to W14  zero                                         zero
W15         CRC-32C of the 120 bytes of W0 to W14        CRC-32C of the payload
=========== ============================================ =====================

Slot poison s is set when any DRAM beat of payload beats 512s to 512s+511
returned an error. The host tag, entry index and stamp of a slot that is not
valid are zero.

================== ========= ===================== ===================================
Page type          Type code Payload               Header
================== ========= ===================== ===================================
data               1         slot s is the 4 KiB   slot fields, offset 0, valid
                             cache entry of slot   length 4,096 times the valid slots
                             s, zeros for unused
                             slots
journal            2         journal tail bytes    offset in the dumped tail, valid
                             from the offset,      length, no slots, but slot poison
                             zero after the valid  s marks payload beats 512s to
                             length                512s + 511 read with a DRAM error
bitmap             3         bitmap bytes from     offset in the bitmap, valid
                             the offset, zero      length, no slots, but slot poison
                             after the valid       s marks payload beats 512s to
                             length                512s + 511 read with a DRAM error
seal               4         seal payload          sequence number N, offset 0, valid
                                                   length 16,384, no slots
tag                5         host tags of 1,024    offset 16,384j in the tag table,
                             entries               valid length 16,384, no slots
================== ========= ===================== ===================================

Data pages hold four dumped entries each, in drain order, and the last data
page may hold fewer. Skipped entries take no slot.

Journal and bitmap
~~~~~~~~~~~~~~~~~~

The journal is a ring of ``JOURNAL_SIZE`` bytes at ``JOURNAL_BASE`` (size a
multiple of 1 KiB). At the freeze the tail is snapshotted. It holds the L
bytes from ``JOURNAL_START`` forward, where L is ``(JOURNAL_END -
JOURNAL_START) mod JOURNAL_SIZE``, or the whole ring when the two pointers
are equal and ``JOURNAL_FULL`` is set. Equal pointers with ``JOURNAL_FULL``
clear give an empty tail and no journal page. A tail that is not empty is
taken whole and widened outward to 1 KiB. It starts at ``JOURNAL_START``
rounded down, its newest byte lies in the KiB below its end, which is
``JOURNAL_START`` + L rounded up to 1 KiB, and its length is the distance
between the two, but never more than ``JOURNAL_SIZE``. These sums are
computed without wrapping at 2^32. An end just behind the start therefore
gives the whole ring, from the start rounded down. With a ring of 65,536
bytes, a start of 5,720 and an end of 5,320 give L = 65,136 and a tail of
65,536 bytes from offset 5,120, in four journal pages. A tail whose widened
length is above 2 MiB keeps the 2 MiB that end at its end (as a ring
offset) and is marked truncated. With a ring of 3 MiB, a start of 5,720 and
an end of 5,320, the dumped 2 MiB start at ring offset 6,144 + 1 MiB and end
at 6,144. Journal page j covers tail bytes 16,384j onward (DRAM ring offset
``(start + 16,384j) mod size``, wrapping, where start is the tail's start).
The bitmap is ``BITMAP_LEN`` bytes at ``BITMAP_BASE`` (a multiple
of 1 KiB, at most 64 KiB). A JOURNAL budget that expires cuts the journal
pages as given under Phase budgets.

Tag pages
~~~~~~~~~

Every dump writes ``TAG_PAGES = ENTRIES / 1,024`` tag pages (8 in the large
build, 2 in the small), so that the host tag of every entry that the seal
marks skipped or poisoned is on flash before the seal. Tag page j holds
entries 1,024j to 1,024j + 1,023. For entry e = 1,024j + i, payload beat 2i
is its host tag and beat 2i + 1 holds its stamp in [31:0] and a one in [32],
both as they stand in wcq at the freeze. Both beats are zero when the entry
is not listed at the freeze. The tag pages do not depend on any entry's
final status, so they are issued right after the bitmap pages. A tag page
that is not placed is recorded in the not-placed bits and makes the dump
incomplete. Firmware matches the tags with the seal's entry status, so it
can fail reads of the host addresses whose newest write was skipped or
poisoned instead of returning older data.

Seal payload
~~~~~~~~~~~~

The seal payload is 2,048 words laid out the same in both builds.

================================= =====================================================
Words                             Contents
================================= =====================================================
0                                 [31:0] ``SEAL_MAGIC`` 0x4C414553, [63:32] generation
1                                 [31:0] N, [32] journal truncated, [33] repeat dump,
                                  [34] some page of the chain not placed (a bit of
                                  words 1,416 to 1,451 is set), [37:35] link count L,
                                  1 to 4
2                                 [31:0] journal bytes dumped, [63:32] bitmap bytes
3                                 [31:0] ``ENTRIES``, [63:32] persisted count
4                                 [31:0] skipped count, [63:32] poisoned count
5                                 [31:0] journal pages, [63:32] bitmap pages
6, 7                              zero
8 to 1,159                        CRC of page i in bits [32(i%2)+31 : 32(i%2)] of
                                  word 8 + i/2, zero for i >= N
1,160 to 1,415                    2-bit status of entry e in bits [2(e%32)+1 : 2(e%32)]
                                  of word 1,160 + e/32
1,416 to 1,451                    bit i%64 of word 1,416 + i/64 is set when page i
                                  was never placed
1,452 to 1,455                    link k < L: [31:0] first sequence number,
                                  [63:32] generation. Zero for k >= L
1,456 to 2,047                    zero
================================= =====================================================

Entry status codes: 0 not acknowledged (not listed at the freeze), 1
persisted, 2 skipped, 3 poisoned. In a repeat dump the codes cover the whole
chain, so a persisted entry may be held by a page of an earlier link. The
counts of words 3 and 4 are counts of these codes. A page that still fails
after 3 retargets is *not placed*. Its data entries become skipped, a journal
page not placed marks the journal truncated, and a bitmap or tag page not
placed is only recorded in the bits of word 1,416 onward. Not-placed bits of
inherited data pages are carried into the repeat dump's seal.

Every acknowledged entry listed at the freeze has exactly one status of 1, 2
or 3, and every other entry has status 0.

Space
~~~~~

The pool (``registers.rst``) lists, per die, the pre-erased blocks in the
order they are used, plus up to four reserve blocks that only retargets, tag
pages and the seal use. Tag pages and the seal take a reserve block only
once the ordinary pool is used up.

A data page is issued only while the pool pages left, minus the pages
already committed to queued jobs, exceed the journal, bitmap and tag pages
and the seal still to come, and while the sequence numbers left below
``MAX_PAGES`` cover the same pages. When that fails, the entries gathered
for that page and every later dump entry are skipped (pool-exhausted
event), and the journal, bitmap, tag pages and seal are still written. The
entries of the page that failed stay counted in the in-flight energy F of
the energy rule, which can only add a class-cut event, because every later
entry is skipped for space anyway. A journal page is issued only while the
same difference exceeds the bitmap and tag pages and the seal still to come.
Otherwise no further journal page is issued and the journal is marked
truncated, so the bitmap and tag pages keep their room.

ARM is refused with ``EMPTY_POOL`` when the ordinary pool pages (every
die's ``POOL_COUNT`` times ``PAGES_PER_BLOCK``, over the enabled channels
and dies) are fewer than ``TAG_PAGES`` plus the bitmap pages
(``BITMAP_LEN`` / 16,384 rounded up) plus 1, or when fewer than two valid
reserve blocks lie on different dies of enabled channels below ``DIES``.
Together with the journal rule this keeps room for the bitmap and tag pages
when no program fails, and a failed program can fall back on the reserve
blocks.

Placement
~~~~~~~~~

Pages go to dies round-robin, channel first (channel 0 die 0, channel 1 die
0, ... channel 0 die 1, ...) over the enabled channels and the first
``DIES`` dies, skipping a die that has a program in flight or no pool space.
The exact die a page lands on therefore depends on timing, and tests must
find pages by their headers. Within a die, pages fill the current pool block
in page order and then move to the die's next pool block. On a failed program
the block is abandoned, the die moves to its next block and the page is sent
again from its source with the same sequence number. A die with no block left
is retired and the page goes to another die. A page is retargeted at most 3
times. The two lanes never stream to the same channel at the same time.

Resume
------

Firmware loads the scan list, ``PAGES_PER_BLOCK``, the accepted generation
range, ``SCAN_COUNT`` and the read retry table, and issues RESUME in IDLE. The
scan reads flash through the flash queue and the decoders and ends in IDLE
with the result in ``RESUME_STATUS`` and the manifest readable through the
scan window.

Walk
~~~~

Both passes walk the scan list die by die, with every die at work at once. A
die is a channel and a die number, and the entries of one die are taken in
scan list order, each from page 0 upward, one after the other. Entries of
different dies are walked side by side. Within an entry the first erased page
ends the entry, and an entry also ends after its last page
(``PAGES_PER_BLOCK`` pages).

When RESUME starts, one sweep reads scan list entries 0 to ``SCAN_COUNT`` - 1
once, in order, one a cycle, and links the entries of each die: a first entry
for each die and, for each entry, the next entry of the same die. An entry
that names a channel or die number that the build lacks (channel at or above
``CHANNELS``, die at or above 4) is left out of every walk, and with
``PAGES_PER_BLOCK`` of zero every entry is. The links serve both passes of
both candidates, so no later step searches the list. When an entry ends, its
die goes on with its next entry, and a die with no next entry is done. A pass
starts every die at its first entry, and its walk has ended when every die is
done.

A die has at most one read outstanding in resume, from the request of its
first attempt to its verdict (a read that is retried has several attempts, see
Read retry). The walk of a die is therefore a chain of reads in a fixed order,
and only the timing of the chains against each other depends on the flash and
the decoders. A read's identity in resume is its die. Each cycle resume hands
at most one request to fq. When several dies have a request ready, the order
is free, and nothing in the results depends on it.

Pass 1
~~~~~~

Pass 1 reads only the trailer codeword of each page it walks. A trailer is
*erased* when, on an attempt at the default level, the decoder fails and at
most 16 of its 1,024 raw message bits are zero. An erased trailer ends its
entry. A trailer is rejected and counted when it is uncorrectable at every
attempt, when its magic or header CRC is wrong, or when it is out of range
(sequence number at or above ``MAX_PAGES``, unknown page type, or generation
outside ``GEN_MIN`` to ``GEN_MAX``). Every other trailer is *accepted*, and
the die's walk goes on with the next page after any verdict but an erased one.

The *scan position* of a page read through entry k is the pair (k, page), and
positions are ordered by entry first, then page. A block listed twice has two
positions for each page. From the accepted trailers, pass 1 finds the newest
generation G and keeps the seal copies of G and of G - 1, each as the four
lowest scan positions among the seal trailers of that generation, with the
address of each and the level at which its trailer decoded. Verdicts arrive in
an order that depends on timing, so the copies are inserted in position order
as they come, and a copy above four lower ones is dropped. A block listed
twice gives one seal page two positions, and the four copies must be four
different pages, so a copy whose address equals that of a copy already kept
only moves that copy to the lower of the two positions, with the level of the
read at that position. When a newer generation turns up, the copies of the old
G become those of G - 1 if it is exactly one below the new G, and are cleared
otherwise.

The newest accepted generation is written to ``RESUME_NEWEST`` when pass 1
ends, so firmware can pick a larger one for its next ARM. A RESUME stopped
before the end of its pass 1 leaves the value of the RESUME before it. Accepted trailers whose generation is
neither G nor G - 1 are counted as stale once pass 1 has ended. Pass 2 counts
no stale page, and it counts no erased page, rejected trailer or failed seal
copy either, because pass 1 and the seal check have counted those.

Seal check
~~~~~~~~~~

The candidate is G first. Its seal copies are read in full, one at a time,
until one passes. A copy *passes* when every codeword decodes, the header
magic and CRC are good, the type is seal, the generation is the candidate's,
the payload CRC after correction equals the header's, the payload's seal
magic and generation are good and its N is below ``MAX_PAGES`` and equal to
the header's sequence number, and its links are well formed: L from 1
to 4, link 0 starts at 0, first sequence numbers strictly increase and stay
at or below N, generations strictly increase, and link L - 1 has the
candidate's generation.

The copies are read in two rounds, so every copy is tried once before any is
read again. The rounds cover the candidate's own copies, up to four, and
after a fall-back the copies of G - 1 go through them the same way. The first
round reads each copy in position order at its start level, the level at
which its trailer decoded in pass 1. The second round takes, again in
position order, each copy whose first attempt had an uncorrectable codeword,
and reads it at the rest of its levels in order (see Read retry) until it
passes or its levels run out. A copy that failed a check after decoding, or
that has passed, is not read again.

A copy that passes at level 0 ends the check at once and is used. A copy
that passes at a shifted level is kept, and the check goes on, because a
failed seal program can leave a copy that decodes only at an offset ahead
of its good retarget. When both rounds end with no copy passing at level 0,
the kept copy with the lowest position is used. For example, with copies A
(start level 2) and B (start level 0) in that order, where A passes only at
level 2 and B at level 0, the first round reads A at level 2, keeps it, reads
B at level 0 and uses B. With ``RETRY_COUNT`` at 0 every copy starts at level
0, the second round is empty and the check reads the copies in position order
until one passes. Every copy read that did not pass is counted as a failed
seal copy, once. The
passing copy's page CRC list, not-placed bits and links are loaded, and its
level goes into manifest entry N. The seal
check starts only once the walk of pass 1 has ended and its last verdict is
in, and no other read is between its command and its last beat beside a seal
copy. A status of a read of pass 1, or of the pass 2 before a fall-back, can
still be due.

Pass 2
~~~~~~

Pass 2 clears the page table and walks the scan list again, reading
trailers, with the same erased rule. A copy is *wanted* when its trailer is
accepted, it is not a seal, its sequence number s is below N, its generation
is the one that the candidate's links give for s, and s is not flagged not
placed. Pages of the chain's earlier links are found this way in the same
walk. A trailer whose generation does not match its link is skipped like any
other stale page.

Every wanted copy is read in full (``FOP_READ_PAGE``) as the die's next read,
so the die reads no further trailer until the verdict of that full read. The
copy *passes* when every codeword decodes and the payload CRC after
correction equals the seal's CRC for s. A wanted copy that does not pass is
counted as a conflicting duplicate, and the uncorrectable chunks of its last
attempt are counted too. The candidate is good when every page below N has a
passing copy or is flagged not placed.

For each s the page table keeps one passing copy, with its address, page
type, earlier-link bit and the level at which it decoded. A copy that decoded
at the default level is preferred over one that decoded at a shifted level,
and between copies equal in that the lower scan position wins. We prefer the
default level because a copy that decodes only at an offset is often what a
failed program left beside its good retarget, and firmware reading it back
at the wrong level would not decode it. For example, if copy X of page s
(entry 3, page 7) decodes at level 2 and copy Y (entry 9, page 1) at level
0, Y is kept. Had both decoded at level 0, or at levels 2 and 1, X would be
kept.

Page verdicts arrive in any order, and two of one sequence number can arrive
in consecutive cycles. Every update of the page table goes through one
read-modify-write path that compares the level preference and then the scan
position of the copy with those stored, so the result is the same in every
order. Pass 2 ends once its walk has ended and the verdict of every read of
the pass is in.

Read retry
~~~~~~~~~~

NAND read thresholds drift with retention and temperature, and a drive that
has lost power has usually seen both, so a page that fails to decode at the
default level often decodes at a shifted one. Resume therefore reads such a
page again at other levels before it gives the read its verdict. Level 0 is
the default level (offset 0), and with K = ``RETRY_COUNT``, level k for k
from 1 to K is the offset in ``RETRY_OFFSETk``. Each command of a read is an
*attempt*. An attempt is an ordinary read command of the read's kind to the
read's address, with the offset of its level, so at the ports a retry is a
new read of the same die.

``RETRY_COUNT`` resets to 0. With K = 0 every read has one attempt at offset
0, so no read is repeated, the two retry counters stay at zero,
``RETRY_FAIL`` never pulses and every level word of the manifest reads zero.

Attempts
^^^^^^^^

A read is retried only when an attempt does not decode:

========== ===========================================================
Read kind  The attempt decodes when
========== ===========================================================
trailer    the decoder does not fail on the trailer codeword
seal copy  the decoder fails on none of the 17 codewords (16 chunks and
           the trailer)
page       the decoder fails on none of the 17 codewords
========== ===========================================================

The checks that follow a decode never cause a retry. These are the magic,
header CRC and range of a trailer, the payload CRC of a seal copy or page
and the checks of the seal payload. A page whose codewords all decode but
whose payload CRC differs from the seal's is a conflicting duplicate at
once, because a CRC that fails after correction points at other data (a
torn or stale page), not at a shifted threshold. Codewords of different
attempts are never combined, and an attempt decodes or fails as a whole.

Apart from erased trailers (below), an attempt that does not decode is
followed by the next level of the read's order, until the read decodes or
its levels run out, so a read is commanded at most K + 1 times. A seal copy
gets its later attempts only in the second round of the seal check, if
there is one. A read that decodes at some attempt goes on from there as a
read that decoded at the default level would. The level of that attempt is
the *level* of the read, which sets where later reads start (below), weighs
in the page table's choice and goes into the manifest. A read that decodes
at no attempt gets the verdict of its last attempt: an uncorrectable
trailer, a failed seal copy, or a conflicting duplicate whose uncorrectable
chunks are those of its last attempt.

Resume decides at the end of each attempt, once its last codeword has been
decoded, and requests the next attempt as the die's next read. The die
stays outstanding from the first attempt to the verdict, and fq and the
decoders handle each attempt like any other read (see Reads and decoders).

Order of levels
^^^^^^^^^^^^^^^

Each read tries every level from 0 to K once, in a fixed order: its start
level first, then level 0, then levels 1 to K in order, leaving out the
start level. A trailer read starts at its entry's remembered level (below).
A full read starts at the level at which its own trailer decoded, which for
a page is the trailer read of the same position just before it in pass 2,
and for a seal copy its trailer read in pass 1.

For example, take K = 3 with the offsets -6, +6 and -12 in
``RETRY_OFFSET1`` to ``RETRY_OFFSET3`` (written as 0xFA, 0x06 and 0xF4). A
read that starts at level 0 tries the offsets 0, -6, +6 and -12 in that
order, and one that starts at level 2 tries the offsets +6, 0, -6 and -12.

Erased pages
^^^^^^^^^^^^

A trailer is judged erased only on an attempt at level 0. A trailer read
that starts above level 0 and fails there is read next at level 0, as its
order gives. If that attempt meets the erased rule, the entry ends with no
further attempt, the page counts as an erased page and in no other counter,
and no event is logged. A failed attempt at a shifted level is never taken
as erased, whatever its raw bits, and a trailer that fails at level 0
without being erased goes on through its order. A programmed page that has
lost so much charge that it reads as erased at level 0 ends its entry, like
any erased page, even if a shifted level would have decoded it, because an
erased page must end its entry after one attempt.

Remembered level
^^^^^^^^^^^^^^^^

Each scan list entry remembers the level of its last trailer read that
decoded. Every entry's level is set to 0 when RESUME starts and again when
a fall-back starts. Only the entry's own trailer reads write it: a trailer
read that decodes writes its level, whatever its header checks find, and an
uncorrectable or erased one leaves it. A full read never writes it. The
trailer reads of one entry are made one after the other in page order, so
the level at which a trailer read starts depends only on the entry's
earlier trailers. Pass 2 of G starts each entry at the level that pass 1
left, so a block that has drifted as a whole pays for its retries once, on
its first page in pass 1.

Continuing the example, an entry whose pages 0 and 2 decode only at +6,
whose page 1 decodes only at the default and whose page 3 is erased is read
in pass 1 as follows:

====== ================= ====================================== ===========
Page   Offsets commanded Outcome                                Entry level
                                                                after it
====== ================= ====================================== ===========
0      0, -6, +6         decodes at level 2                     2
1      +6, 0             decodes at level 0                     0
2      0, -6, +6         decodes at level 2                     2
3      +6, 0             erased at level 0, the entry ends      2
====== ================= ====================================== ===========

Pages 0 to 2 each count as a read retried and as a read that decoded only
after a retry, and page 3 only as an erased page. Pass 2 of G then starts
the entry at level 2, so page 0 takes one attempt, at +6, and its full read,
if it is wanted, starts at +6 as well.

Counters and events
^^^^^^^^^^^^^^^^^^^

``RESUME_RETRIED`` counts the reads that had more than one attempt, and
``RESUME_RECOVERED`` the reads that decoded only after a retry, at an
attempt other than their first. A read that decodes after a retry and then
fails a later check (a header check, or a payload CRC) is counted in both.
An erased trailer is counted in neither, even after a failed attempt at its
start level. Both count the reads of every pass and every seal check of the
RESUME, pass 2's trailer reads included, so a trailer retried in pass 1 and
again in pass 2 counts twice. A seal copy is one read, whichever round its
attempts fall into. The difference of the two counters is the number of
retried reads that decoded at no attempt.

A RESUME that ends with a result and has at least one such read pulses
``RETRY_FAIL`` once, in the cycle of its ``RESUME_DONE`` pulse, so the log
takes ``RESUME_DONE`` first. Its argument is the address and kind of one of
those reads: the one with the lowest scan position, where a seal copy has
the position of its seal page, and among reads of one position the earliest
in the order pass 1, seal check of G, pass 2 of G, seal check of G - 1,
pass 2 of G - 1, with a trailer read before the full read of the same
position. Those phases follow one another and the minimum over each is the
same in every order, so the argument does not depend on timing. A single
event keeps a dump with a torn page on every die, which is the usual state
after a cut in the middle of a dump, from filling the 64-entry log.

Results do not depend on timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every read that a pass makes, and its verdict, follows from the flash
contents, the scan list and the candidate alone, so the set of reads of each
pass is fixed, whatever the order of the verdicts. The chosen generation, the
seal copy used, the manifest, ``RESUME_NEWEST``, the seal copies tried and
every counter are functions of those sets. A second copy of a page is read
in full even when the first one has already passed, because reading it only
when the first failed would make the duplicate counters depend on which
verdict came first. Duplicates come from failed programs and from a block
listed twice, so the extra reads are few.

This holds with read retry too, as long as the flash returns the same data
for the same address and offset. Verdicts of different reads still come in
any order, but the attempts of one read follow from its start level and its
own decodes alone. The start level of a trailer read is its entry's
remembered level, which only the entry's own earlier trailers write, in
page order, and a full read starts at the level of its own trailer. The
levels tried, the verdict and the level of every read are therefore fixed,
and so are the copy that the page table keeps, the seal copy used and its
level, the manifest with its level words, the two retry counters, and
whether ``RETRY_FAIL`` pulses and with which argument.

Fall-back and end
~~~~~~~~~~~~~~~~~

If no seal copy passes, or a page is missing, resume falls back once to G - 1,
when it has seal copies. The fall-back starts only when the walk of G has
ended and no read of G waits for its verdict (a read whose next attempt is
still to come is waiting), because the seal check of G - 1 loads the seal CRC
list and its pass 2 clears the page table. The fall-back sets the remembered
level of every entry to 0, and the seal copies of G - 1 start at the levels
that pass 1 kept with them. Only statuses of reads of G can still be due then.
If G - 1 fails too, the result is "no valid dump". A RESUME that ends with a
result returns to IDLE, and pulses ``RESUME_DONE``, only once every read it
commanded has returned its status.

A fault qualified during RESUME stops the scan. No further request is made,
and a request already offered to fq stays offered until fq takes it. From the
cycle after the fault pulse, fq shows no new command and drops every read
that it holds and has not shown. A command already shown stays until its
channel takes it. A read command that fq has already passed to a channel's
command slot is still taken by the channel, so at most ``CHANNELS`` + 1 read
commands follow the fault pulse, one from each slot and the one shown. The
data of every read commanded is taken at the channel ports, passes the
decoders and is discarded. The stop ends,
and the mode returns to IDLE with the result "stopped", only once fq holds no
read (commanded or not) and none is offered to it, every read commanded has
returned its last beat and its status, and the decoders and checkers are
empty. So no beat of a stopped scan can reach a later RESUME, which starts
from scratch. The counters and the manifest of a stopped scan depend on where
it stopped and are not defined.

A stop in the middle of a retry follows the same rule, because each attempt
is a read of its own. An attempt that resume has not yet requested is never
requested, and one that fq holds and has not shown is dropped like any other
read not yet commanded. The data of a stopped scan leads to no further
attempt, and a stopped RESUME never pulses ``RETRY_FAIL``.

Reads and decoders
~~~~~~~~~~~~~~~~~~

Resume hands fq every read on one request stream. A request carries the
address, the kind of the read (trailer, seal copy or page) and the offset of
the attempt, and fq keeps it in a table with one place for each die. Every
attempt of a read is a request of its own, made after the attempt before it
has been decoded, and fq commands it with its offset like any other read of
its die. The place is freed in the cycle its command is taken, so fq holds at
most one read per die beside the one that the die may still have in flight.
Resume makes a request only for a die with nothing outstanding, or for the
next attempt of the die's own read once the attempt before it has been
decoded, so the die's place is always free and fq takes the request in the
cycle it is offered. A read in the table is commanded once its die has no
operation in flight and its channel takes a command, so reads of different
dies go to the channels side by side, on one channel or on several. When
several reads could be commanded in one cycle the order is free. A command
that is shown and not taken stays unchanged until its channel takes it.

Read data on a channel comes back in command order, so a die's data can wait
behind another die's read on the same channel. A read is bound to a decoder
when its first beat is at the port with the read at the head of its channel's
order: a trailer read to a decoder with no trailer read bound, a full read (a
page or a seal copy) to a decoder with no full read bound. A decoder with no
read of either kind bound is preferred, and among equals the lowest-numbered
one takes the read. Where several channels wait for the same kind of decoder,
the channel after the one bound last for that kind, in circular order, goes
first. The read keeps its decoder until its last beat has gone in, and the
decoder can take another read of that kind from the next cycle. A full read waits at the head of its channel only while every
decoder has a full read bound, and a trailer read only while every decoder has
a trailer read bound.

A decoder takes at most one full read and one trailer read at a time on its
input, a codeword at a time. Whenever a codeword has ended, or the decoder's
input has nothing in progress, the next codeword is the trailer read's if that
read was bound before the current cycle, and otherwise the full read's next
codeword. A codeword that has started runs to its last beat before any other
beat reaches that decoder. For example, a trailer read bound while decoder 1
is in chunk 5 of a page goes in after the last beat of chunk 5, and chunk 6
follows it. The codewords of a page that has passed its last beat may still be
in the decoder while the next page goes in. Decoded codewords leave the
decoder in the order they went in, and fq tells resume the kind and die of
each one in that order, so each verdict carries the identity of its read and
verdicts of different decoders come in any order.

Bounds
~~~~~~

Every loop is bounded by the scan list length, the pages per block, the four
seal copies, the two candidates and the ``RETRY_COUNT`` + 1 attempts of a
read. The time of a pass is bounded by charging each die's chain of attempts
as if the die were alone, and adding the decoder and channel time that other
dies' attempts can take from it. R is the channel's read time, from the
command taken to the first beat plus from the last beat to the status, the
largest of those of the channels that the pass reads.

====== ================ ========================================================
Figure Cycles           Made of
====== ================ ========================================================
C      6                a request to its command at the channel port
S      ``CHANNELS`` + 3 a status at the channel port until the die's place can
                        command again
D      4,264            a page at the decoder input, 2 × ``PAGE_BEATS``
B      40               a trailer codeword at the decoder input
W      6                the end of an attempt (its verdict or the decision to
                        retry) to the die's next request
V      485              the end of an attempt after its last beat, behind a
                        long codeword in the decoder: its Chien search and
                        readout (264 + 128), the Berlekamp-Massey, Chien search
                        and readout of a trailer (34 + 40 + 16) and the
                        checker (3)
====== ================ ========================================================

A trailer attempt of a die costs Tt = W + C + R + 264 + B + V + 128 + S cycles
alone, the 264 being a page codeword already in progress at its decoder input
and the 128 the readout that frees the chunk slot the page's next codeword
needs. A full attempt costs Tp = W + C + R + D + V + S. A retry costs what a
first attempt costs, so the figures count attempts. For die d with nt(d)
trailer attempts and np(d) full attempts in the pass, its chain is
nt(d) × Tt + np(d) × Tp. With nt and np the attempts of the whole pass, and
for channel c the sum Q(c) of np(d) × D + nt(d) × B over its dies, the pass
takes at most

  ceil((np × D + nt × B) / ``DECODERS``) + max over c of Q(c) + max over d of
  the chain of d + V + 10

cycles, counted at the ports from the first command of the pass to the end of
the pass, a command's cycle being the one in which its channel takes it. The
first term is decoder time taken by other dies, the second is time the last
die's data waits behind other dies of its channel, and the 10 covers the end
of the pass. The end of pass 1 is the first command of the seal check, or the
``RESUME_DONE`` pulse when no seal check follows. The end of a pass 2 that
ends with a result is the ``RESUME_DONE`` pulse, and the end of a pass 2 that
falls back is the first command of the seal check of G - 1. The seal check is not counted. The bound
holds for channels that take every command when offered, offer each status as
soon as its read time allows and keep their read beats coming as fast as they
are taken.

For example, take one block per die on 16 channels with 4 dies each, every
block holding 34 pages of the dump, one of them the seal, and erased pages
after them. In the large build at R = 8,000 cycles, pass 2 reads 35 trailers
on each die and 34 pages in full on each die but the seal's, 2,240 trailers
and 2,175 pages in all. Then Tt = 8,948, Tp = 12,780 and the longest chain
is 747,700 cycles. Q(c) is at most 585,504, and the decoder term is
(2,175 × 4,264 + 2,240 × 40) / 2 = 4,681,900, so pass 2 must end within
6,015,599 cycles. The pages alone take 4,637,100 cycles of the two decoders.

The attempts of every read follow from the flash contents like the reads
themselves, so a reference model knows nt(d) and np(d) exactly. A bound
from the walk alone follows from the K + 1 attempts of a read, with K =
``RETRY_COUNT``. When the walk of die d makes mt(d) trailer reads and mp(d)
full reads, nt(d) is at most (K + 1) × mt(d) and np(d) at most (K + 1) ×
mp(d), and the pass takes at most

  (K + 1) × (ceil((mp × D + mt × B) / ``DECODERS``) + max over c of Q1(c) +
  max over d of (mt(d) × Tt + mp(d) × Tp)) + V + 10

cycles, with mt and mp the reads of the whole pass and Q1(c) the sum of
mp(d) × D + mt(d) × B over the dies of channel c. For the example above at
K = 3 this gives 4 × 6,015,104 + 495 = 24,060,911 cycles, which allows
every read all four of its attempts. The seal check of one candidate makes at
most 4 × (K + 1) full attempts, one at a time, each within Tp.

These bounds assume the worst for every read. A block whose pages decode at
one shifted level pays for its retries on its first page only, because the
remembered level carries the level to the next page and into pass 2, so a
dump that has drifted block by block costs little more than one that has not.
Pages of one block whose windows do not overlap are the expensive case. A
page that decodes only at level 8 after one that decoded only at level 7
starts at level 7 and takes all K + 1 attempts.

At the flash ports this gives the following, for every build:

* At most one read per die is between its command and its status.
* The reads of one die come in a fixed order: its entries in scan list order,
  each from page 0 up to its first erased page or its last page, and in pass 2
  each wanted page's full read right after the last attempt of the trailer
  read of the same address.
* The attempts of a read go to the same address with the offsets of the
  read's order of levels. Those of a trailer or page read follow one another
  with no other read of that die between them, and those of a seal copy are
  split over the two rounds of the seal check. A read is commanded at most
  ``RETRY_COUNT`` + 1 times, and with ``RETRY_COUNT`` at 0 every read command
  carries offset 0.
* In a pass, reads of different dies overlap. When every channel's R is at
  least 8 × ``CHANNELS`` + 16 cycles, there is a cycle of pass 1 in which
  every die that holds a walked entry has a read between its command and its
  status.
* In the seal check the seal copies are read in full one at a time, and no
  other read is between its command and its last beat beside them.
* While fewer than ``DECODERS`` reads of one kind (trailer, or full) are
  between their first beat taken and their last beat taken, the first beat of
  a read of that kind at the head of its channel is taken within 394 cycles
  (two cycles to bind, a codeword of 264 cycles in progress and the readout
  of 128 that frees its chunk buffer), not counting the cycles in which a
  beat of a trailer read is taken at any channel port, because a trailer
  codeword goes ahead of a page's next codeword.
* After a fault pulse during RESUME at most ``CHANNELS`` + 1 read commands
  are taken.

Results
~~~~~~~

=============== ============================================================
Field           Meaning
=============== ============================================================
result          0 never run, 1 valid dump found, 2 no valid dump, 3 stopped
fell back       the chosen generation is G - 1
seal copies     seal copies read in full for the chosen generation, each
                counted once whatever its attempts
generation      the chosen generation
pages           N + 1 of the chosen generation, 0 when none
=============== ============================================================

Counters, 16 bits each, saturating, cleared when RESUME starts: erased
pages, uncorrectable trailers, magic or header CRC failures, out-of-range
headers, stale generations, conflicting duplicates, failed seal copies,
uncorrectable chunks in pass 2, reads retried and reads that decoded only
after a retry (see Read retry).

The manifest has N + 1 entries, one per sequence number, each with a valid
bit, the page type, an earlier-link bit set for pages of a link other than the
last, the flash address and the level at which the copy decoded. Pages flagged
not placed are not valid. Entry N is the seal copy used. A copy with a level
above 0 may not decode at the default level, so firmware reads it back at the
offset of that level, as the retry table stood for the RESUME. Firmware reads
the seal through entry N for the entry status and the links, and the tag pages
through their entries. A fall-back candidate is a whole chain of its own, so
when the newest seal of a chain is damaged, the seal before it still reaches
every page of the earlier links. The layout is in ``registers.rst``.
