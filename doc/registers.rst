Pasubio-PLP registers
=====================

Firmware reaches the block through an APB4 slave with a 16-bit byte address
and 32-bit data. Every register is 32 bits wide and word aligned. The address
space has three regions: the control and status registers, a window onto the
block pool held by the flash queue, and a window onto the scan list and
manifest held by the resume engine. Window accesses are forwarded to the
unit that owns the memory, and the APB access waits until that unit answers.

=================== ================================ ==========================
Byte address        Region                           Word address in the unit
=================== ================================ ==========================
0x0000 to 0x0FFF    control and status registers     none
0x1000 to 0x3FFF    unmapped                         none
0x4000 to 0x7FFF    pool window (flash queue)        (PADDR - 0x4000) >> 2
0x8000 to 0xFFFF    scan window (resume engine)      (PADDR - 0x8000) >> 2
=================== ================================ ==========================

The C header ``sw/psb_regs.h`` carries the offsets, fields, codes and window
layouts of this document. Offsets are named ``PSB_REG_`` and the register name
(``PSB_REG_CMD_STATUS``), and fields ``PSB_`` with the register and field
names (``PSB_STATUS_CFG_OK``).

Access timing
-------------

We register the APB outputs. A control register access is decoded in its
setup cycle (PSEL high, PENABLE low), and PREADY is high in the first access
cycle, so the transfer has no wait state. The register update of a write
happens at the clock edge that ends the setup cycle, and a read returns the
value the register or status input held in the setup cycle. For example, a
write to ``FAULT_WINDOW`` followed at once by a read of it returns the new
value, and ``o_cfg`` carries the new value from the first access cycle on.

A window access sends its request to the unit in the first access cycle and
holds PREADY low until the unit answers. PREADY rises in the cycle after the
unit's answer, so a window access takes at least two wait states, and more
while the unit is busy. There is no time-out.

PREADY, PSLVERR and PRDATA are low outside the cycle that completes a
transfer, and PREADY is low during reset. Accesses are served from the first
cycle after reset. If the setup cycle of a transfer fell inside reset, the
access phase gets one wait state and then completes normally. A transfer
whose access phase meets a reset is served in the same way, as if its setup
cycle were the last reset cycle, so a write takes effect after the reset
and a read returns the value after the reset. PPROT is ignored.

Errors
~~~~~~

A refused access completes with PSLVERR high and changes nothing. A refused
read returns zero, and PRDATA is zero on writes.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Access
     - Result
   * - any access with PADDR[1:0] not zero
     - PSLVERR
   * - write with PSTRB other than 4'hF
     - PSLVERR, nothing written
   * - read or write of an unmapped or reserved address (0x1000 to 0x3FFF
       and the holes of the register map below)
     - PSLVERR, read data zero
   * - write to a read-only register
     - PSLVERR
   * - write to a configuration register with a bit set above its field, or
       a value its check below refuses
     - PSLVERR, value kept
   * - write to a configuration register (other than ``JOURNAL_START``,
       ``JOURNAL_END`` and ``JOURNAL_FULL``) while the mode is not IDLE or a
       command is busy
     - PSLVERR, value kept
   * - write to ``CMD`` with a value above 2, or while ``CMD_STATUS.BUSY``
       is set
     - PSLVERR, no command sent
   * - pool window access to a word the layout does not define
     - PSLVERR, not forwarded
   * - pool window or scan list write with a value that the window layout
       below refuses
     - PSLVERR, not forwarded
   * - write to either window while the mode is not IDLE or a command is
       busy
     - PSLVERR, not forwarded

Register map
------------

Access codes: RO read-only, RW read and write, W1C write one to clear, WC any
write clears, RP read-only where a read pops an entry. Reset values marked
with a build parameter follow the build (the small build has 8 channels and
the large build 16). Every address in 0x0000 to 0x0FFF that is not listed
here is reserved and refused.

Identification and commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~

======== ==================== ====== ============== ===================================
Offset   Name                 Access Reset          Contents
======== ==================== ====== ============== ===================================
0x000    ``ID``               RO     0x50534C01     [31:8] "PSL" in ASCII, [7:0] version 1
0x004    ``BUILD``            RO     see below      build parameters
0x010    ``CMD``              RW     0x00000000     [1:0] command, reads back the last
                                                    command written
0x014    ``CMD_STATUS``       RO     0x00000000     [2:0] status, [5:4] command,
                                                    [31] busy
======== ==================== ====== ============== ===================================

``BUILD`` holds [7:0] ``CHANNELS``, [11:8] ``DIES``, [13:12] ``LANES``,
[15:14] ``DECODERS`` and [31:16] ``ENTRIES``. It reads 0x08005408 in the
small build and 0x2000A410 in the large build.

Status
~~~~~~

======== ========================= ====== ========== ======================================
Offset   Name                      Access Reset      Contents
======== ========================= ====== ========== ======================================
0x020    ``STATUS``                RO     0x00000080 fields below
0x024    ``VFILT``                 RO     0x00000000 [11:0] filtered hold-up voltage code
0x028    ``ENERGY``                RO     0x00000000 [31:0] energy estimate
0x02C    ``TAGS_IN_FLIGHT``        RO     0x00000000 [10:0] write tags in flight, 0 to 1,024
0x030    ``HEALTH_CAP``            RO     0x00000000 [15:0] capacitance of the last kept
                                                     health test, [31] valid
0x040    ``CLASS_COUNT0``          RO     0x00000000 [13:0] listed entries of class 0
0x044    ``CLASS_COUNT1``          RO     0x00000000 [13:0] class 1
0x048    ``CLASS_COUNT2``          RO     0x00000000 [13:0] class 2
0x04C    ``CLASS_COUNT3``          RO     0x00000000 [13:0] class 3
0x050    ``DUMP_PERSISTED``        RO     0x00000000 [13:0] entries persisted by the last dump
0x054    ``DUMP_SKIPPED``          RO     0x00000000 [13:0] entries skipped
0x058    ``DUMP_POISONED``         RO     0x00000000 [13:0] entries poisoned
0x05C    ``DUMP_PAGES``            RO     0x00000000 [12:0] pages issued before the seal (N)
0x060    ``RESUME_STATUS``         RO     0x00000000 [1:0] result (0 never run or running,
                                                     1 valid dump, 2 no valid dump,
                                                     3 stopped), [2] fell back,
                                                     [3] busy, [7:4] seal copies tried
0x064    ``RESUME_GENERATION``     RO     0x00000000 [31:0] chosen generation
0x068    ``RESUME_PAGES``          RO     0x00000000 [12:0] N + 1 of the chosen generation
0x06C    ``DUMP_GENERATION``       RO     0x00000000 [31:0] generation of the last dump
                                                     that entered DRAIN, repeat dumps
                                                     included
0x070    ``DUMP_LINKS``            RO     0x00000000 [2:0] links of the last dump's chain,
                                                     [28:16] its first sequence number
0x074    ``RESUME_NEWEST``         RO     0x00000000 [31:0] newest accepted generation
                                                     of the last RESUME whose pass 1
                                                     ended
0x078    ``RESUME_RETRIED``        RO     0x00000000 [15:0] reads retried
0x07C    ``RESUME_RECOVERED``      RO     0x00000000 [15:0] reads that decoded only
                                                     after a retry
0x080    ``RESUME_COUNTER0``       RO     0x00000000 [15:0] erased pages
0x084    ``RESUME_COUNTER1``       RO     0x00000000 [15:0] uncorrectable trailers
0x088    ``RESUME_COUNTER2``       RO     0x00000000 [15:0] magic or header CRC failures
0x08C    ``RESUME_COUNTER3``       RO     0x00000000 [15:0] out-of-range headers
0x090    ``RESUME_COUNTER4``       RO     0x00000000 [15:0] stale generations
0x094    ``RESUME_COUNTER5``       RO     0x00000000 [15:0] conflicting duplicates
0x098    ``RESUME_COUNTER6``       RO     0x00000000 [15:0] failed seal copies
0x09C    ``RESUME_COUNTER7``       RO     0x00000000 [15:0] uncorrectable chunks in pass 2
======== ========================= ====== ========== ======================================

Apart from ``HEALTH_CAP``, these registers show the live value from the unit
that drives them, as sampled in the setup cycle. ``HEALTH_CAP`` is captured when a
health test keeps its result (``HEALTH_DONE``) and holds its value through
discarded and aborted tests.

===== ================ ==================================================================
Bits  Field            ``STATUS`` contents
===== ================ ==================================================================
3:0   ``MODE``         sequencer mode, codes below
4     ``PWR_OK``       power qualified good
5     ``ENERGY_VALID`` energy estimate valid
6     ``STALE``        no voltage sample for ``STALE_TIMEOUT`` cycles, estimate held
7     ``CFG_OK``       ``CHAN_ENABLE`` and ``PG_ENABLE`` pass the ARM checks
8     ``HEALTH_BUSY``  capacitor health test running
9     ``SEAL_FAILED``  the seal of the last dump could not be placed
10    ``INCOMPLETE``   the last dump is incomplete (valid once it is sealed)
11    ``RESUME_BUSY``  resume scan running
===== ================ ==================================================================

``SEAL_FAILED`` is set by the seal-failed pulse of the checkpoint unit and
cleared when the next dump reaches DRAIN. After reset ``STATUS`` reads
0x00000080, because the reset configuration passes the ARM checks and power
is not yet qualified. Mode codes: 0 IDLE, 1 RESUME,
2 ARMED, 3 FENCE, 4 SHED, 5 QUIESCE, 6 DRAIN, 7 JOURNAL, 8 SEAL, 9 SEALED.

Events and interrupts
~~~~~~~~~~~~~~~~~~~~~

============== ========================= ====== ========== ==================================
Offset         Name                      Access Reset      Contents
============== ========================= ====== ========== ==================================
0x0A0          ``EVENT_STATUS``          W1C    0x00000000 bit e set by event e
0x0A4          ``IRQ_ENABLE``            RW     0x00000000 bit e enables the interrupt of
                                                           event e
0x0A8          ``IRQ_STATUS``            W1C    0x00000000 bit e set by event e
0x0C0          ``LOG_STATUS``            RO     0x00000000 [6:0] entries in the event log,
                                                           0 to 64
0x0C4          ``LOG_DROPPED``           WC     0x00000000 [15:0] events dropped from the
                                                           log, saturating at 0xFFFF
0x0C8          ``LOG_CYCLE``             RO     0x00000000 [31:0] free-running cycle counter
0x0D0          ``LOG_POP``               RP     0x00000000 [31] valid, [11:8] mode,
                                                           [4:0] event code
0x0D4          ``LOG_TIME``              RO     0x00000000 [31:0] timestamp of the entry
                                                           popped last
0x0D8          ``LOG_ARG``               RO     0x00000000 [31:0] argument of the entry
                                                           popped last
0x100 + 4e     ``EVENT_COUNTe``          WC     0x00000000 [15:0] pulses of event e, e from
                                                           0 to 31, saturating at 0xFFFF
============== ========================= ====== ========== ==================================

Every unit reports events as one-cycle pulses, one bit per event. A pulse on
event e sets bit e of ``EVENT_STATUS`` and ``IRQ_STATUS``, adds one to
``EVENT_COUNTe`` and is written to the event log. Writing a one to a bit of
``EVENT_STATUS`` clears it, and any write to ``EVENT_COUNTe`` sets it to
zero. The offsets 0x0CC and 0x0DC to 0x0FC are reserved.

== ======================== == ========================
e  Event                    e  Event
== ======================== == ========================
0  ``FAULT``                15 ``POOL_EXHAUSTED``
1  ``RETURN``               16 ``HOST_PROTOCOL``
2  ``BOUNCE``               17 ``FLUSH_PROTOCOL``
3  ``STALE``                18 ``CMD_REFUSED``
4  ``SHED_TIMEOUT``         19 ``RESUME_DONE``
5  ``QUIESCE_TIMEOUT``      20 ``RESUME_STOPPED``
6  ``CLASS_CUT``            21 ``HEALTH_DONE``
7  ``DRAIN_TIMEOUT``        22 ``HEALTH_DISCARD``
8  ``JOURNAL_TIMEOUT``      23 ``HEALTH_ALARM``
9  ``SEAL_TIMEOUT``         24 ``REPEAT_DUMP``
10 ``SEALED``               25 ``JOURNAL_TRUNC``
11 ``SEAL_FAIL``            26 ``PAGE_UNPLACED``
12 ``DRAM_ERROR``           27 ``REPEAT_REFUSED``
13 ``PROG_FAIL``            28 ``RETRY_FAIL``
14 ``DIE_RETIRED``
== ======================== == ========================

Event numbers 29 to 31 are unused, and their bits read zero.

Interrupts
^^^^^^^^^^

Every listed event (0 to 28) is an interrupt source and keeps its event bit
number, so bits 28:0 of ``IRQ_ENABLE`` are writable (mask 0x1FFFFFFF). Bits
31:29 of ``IRQ_ENABLE`` and ``IRQ_STATUS`` read zero and ignore writes. An
event pulse sets its ``IRQ_STATUS`` bit whether it is enabled or not, and
the bit stays set until firmware writes a one to it. The interrupt is a
level,

   ``o_irq = |(IRQ_STATUS & IRQ_ENABLE)``

registered, so ``o_irq`` follows the two registers one cycle later. An event
pulse in cycle t sets ``IRQ_STATUS`` from cycle t + 1 and raises ``o_irq``
in cycle t + 2 when the event is enabled. The log itself raises no
interrupt, so firmware that wants to drain it enables the events it cares
about and pops until ``LOG_POP`` reads not valid.

Event log
^^^^^^^^^

The event log is a FIFO of 64 entries held in a two-port RAM. Each entry
holds what firmware needs to order and explain an event after the fact:

========= ===== ===============================================================
Field     Width Contents
========= ===== ===============================================================
code      5     event number e
mode      4     ``STATUS.MODE`` in the pulse cycle
timestamp 32    ``LOG_CYCLE`` in the pulse cycle
argument  32    per event, table below, sampled in the pulse cycle
========= ===== ===============================================================

The mode is the one a ``STATUS`` read whose setup cycle is the pulse cycle
returns. Where an event and a mode change meet, the mode logged depends on
which unit decides the change:

* The sequencer raises its own events at the clock edge that changes the
  mode, so they pulse in the first cycle of the mode entered at that edge
  and log it. ``SEALED`` and ``SEAL_FAIL`` log SEALED, ``REPEAT_DUMP`` logs
  SHED, ``SHED_TIMEOUT`` logs QUIESCE, and a ``REPEAT_REFUSED`` at the
  freeze of a repeat dump logs the mode that the dump returns to (IDLE or
  SEALED). When a power return aborts the dump in the cycle that decides a
  sequencer event, the event logs the mode the abort returns to.
* An event of another unit that makes the sequencer change mode pulses in
  the last cycle of the old mode and logs it, because the sequencer
  changes mode one cycle after the pulse. ``RESUME_DONE`` and
  ``RESUME_STOPPED`` log RESUME, ``FAULT`` logs the mode it was qualified in
  (ARMED when it starts a dump), ``RETURN`` and ``BOUNCE`` log the mode that
  the return aborts or leaves, and a ``JOURNAL_TRUNC`` decided at the
  freeze logs QUIESCE.

So firmware sees the mode that an outside event found and the mode that a
sequencer decision produced. A pulse and the mode are both registered
outputs in every case, so the log samples them together without a hazard.

A protocol error pulses a few cycles after the handshake that carries it,
later while wcq works through earlier operations, and a completion refused
because its entry is not free also waits behind earlier acknowledgments
that ``i_ack_ready`` holds back. The exact cycle, and so the order of these
events against others in the log, is free.

Host protocol errors that pulse in one cycle give a single ``HOST_PROTOCOL``
event. The errors of admissions, completions and abandons taken in one cycle
that concern whether a tag is in flight always pulse together. For example,
a duplicate admission and an abandon of a free tag taken in one cycle add
one to ``EVENT_COUNT16`` and write one log entry.

``LOG_CYCLE`` is a 32-bit counter that reads zero in the first cycle after
reset and increases by one every cycle, wrapping after 2^32 cycles (about
13.4 s at 320 MHz). Reading it gives firmware the present time on the same
scale as the timestamps. The counter does not stop for anything but reset.

Arguments
^^^^^^^^^

The argument is taken from state that the register map or the ports already
show, and bits not listed are zero. "In the pulse cycle" means the value a
register read whose setup cycle is the pulse cycle would return.

== ======================== ===================================================
e  Event                    Argument
== ======================== ===================================================
0  ``FAULT``                ``ENERGY`` in the pulse cycle
1  ``RETURN``               ``ENERGY`` in the pulse cycle
2  ``BOUNCE``               ``ENERGY`` in the pulse cycle
3  ``STALE``                [11:0] ``VFILT``, the value the estimate is held at
4  ``SHED_TIMEOUT``         [7:0] domains requested and not acknowledged,
                            ``o_shed_req & ~i_shed_ack`` in the pulse cycle
5  ``QUIESCE_TIMEOUT``      zero
6  ``CLASS_CUT``            [12:0] entry index and [17:16] class of the entry
                            that cut the dump
7  ``DRAIN_TIMEOUT``        [12:0] ``DUMP_PAGES``, the pages issued so far
8  ``JOURNAL_TIMEOUT``      [12:0] ``DUMP_PAGES``
9  ``SEAL_TIMEOUT``         [12:0] ``DUMP_PAGES``
10 ``SEALED``               [12:0] ``DUMP_PAGES``, which is N of the sealed dump
11 ``SEAL_FAIL``            [12:0] ``DUMP_PAGES``, which is N of the dump
12 ``DRAM_ERROR``           [3:0] AXI ID of the burst that returned the error,
                            which is the lane number. One pulse for each burst
                            with an error beat, in the cycle after its last
                            beat
13 ``PROG_FAIL``            zero
14 ``DIE_RETIRED``          zero
15 ``POOL_EXHAUSTED``       [12:0] ``DUMP_PAGES``
16 ``HOST_PROTOCOL``        zero
17 ``FLUSH_PROTOCOL``       zero
18 ``CMD_REFUSED``          [2:0] status and [5:4] command of the refused
                            command, laid out as in ``CMD_STATUS``
19 ``RESUME_DONE``          [7:0] ``RESUME_STATUS`` in the pulse cycle, which
                            holds the result
20 ``RESUME_STOPPED``       [7:0] ``RESUME_STATUS`` in the pulse cycle
21 ``HEALTH_DONE``          [15:0] capacitance that this test reports, the value
                            ``HEALTH_CAP`` shows after it
22 ``HEALTH_DISCARD``       zero
23 ``HEALTH_ALARM``         [15:0] capacitance that this test reports
24 ``REPEAT_DUMP``          [12:0] ``DUMP_PAGES``, still N of the dump that the
                            repeat dump extends, because its own freeze comes
                            later
25 ``JOURNAL_TRUNC``        [12:0] ``DUMP_PAGES``
26 ``PAGE_UNPLACED``        [11:0] sequence number of the page not placed
27 ``REPEAT_REFUSED``       zero
28 ``RETRY_FAIL``           [26:0] flash address of the read that was retried
                            and failed, laid out as in the manifest, and
                            [29:28] its kind: 0 trailer, 1 seal copy, 2 page
== ======================== ===================================================

The events with a zero argument carry nothing that the ports or registers
show at the pulse. The program failure, for example, is tied to a die inside
the flash queue, and firmware finds the page through ``PAGE_UNPLACED`` or
the manifest.

Logging order
^^^^^^^^^^^^^

A pulse of event e in cycle t is first held as *pending* with its mode,
timestamp and argument of cycle t. Pending events enter the log one per
cycle, in rounds. A round starts in a cycle when no round is running and at
least one event is pending, and it takes every event pending at that moment.
Its events enter the log by ascending event number, one per cycle, and
events that pulse while a round runs wait for the next round. An event that
enters the log in cycle u is counted in ``LOG_STATUS`` and can be popped
from cycle u + 1 on. The earliest is u = t + 1, so a lone event pulsing in
cycle t can be popped by a read whose setup cycle is t + 2.

For example, a power return pulses ``RETURN`` and ``BOUNCE`` together in
cycle t. The round starting in t + 1 logs ``RETURN`` in t + 1 and ``BOUNCE``
in t + 2, and both carry timestamp t.

A round holds at most 29 events, so every pending event enters the log, or
is dropped, at most 57 cycles after its pulse. Events of one cycle always
stay together in the order of their numbers.

Dropped events
^^^^^^^^^^^^^^

No event is lost without being counted in ``LOG_DROPPED``. An event is
dropped, and adds one, in two cases:

* event e pulses while an earlier pulse of e is still pending, and that
  earlier pulse does not leave the pending state (logged or dropped) in the
  same cycle. The earlier pulse keeps its place, and the new one is
  dropped.
* a pending event enters the log while the log holds 64 entries and no pop
  happens in the same cycle. The new entry is dropped, and the 64 entries
  already logged are kept.

We drop the newest entry rather than the oldest because the first events of
an incident (the fault, the first time-out, the first failed program)
explain the ones that follow, and a full log then holds the start of the
story in order. ``EVENT_STATUS`` and ``EVENT_COUNTe`` still record every
pulse, including dropped ones. Several drops in one cycle add their number
at once, and every drop in cycle t shows in ``LOG_DROPPED`` from cycle
t + 1.

Popping an entry
^^^^^^^^^^^^^^^^

A read of ``LOG_POP`` (access code RP) removes the oldest entry and returns
its code, its mode and a valid bit. In the same cycle the entry's timestamp
and argument are copied into ``LOG_TIME`` and ``LOG_ARG``, which keep them
until the next successful pop. Firmware therefore reads ``LOG_POP`` first
and then ``LOG_TIME`` and ``LOG_ARG``, in either order. The pop happens at
the clock edge that ends the setup cycle of the read, like every register
update.

A read of ``LOG_POP`` while the log is empty returns zero, with the valid
bit clear, and changes nothing: ``LOG_TIME`` and ``LOG_ARG`` keep the entry
popped before. A refused access to ``LOG_POP`` (misaligned, or a write)
pops nothing.

A typical drain loop reads ``LOG_POP`` until bit 31 reads zero, reading
``LOG_TIME`` and ``LOG_ARG`` after every valid pop, and then reads and
clears ``LOG_DROPPED``. A timestamp is older than the ``LOG_CYCLE`` read
after it by ``LOG_CYCLE - timestamp`` modulo 2^32.

Reset
^^^^^

A reset empties the log and drops every pending event without counting it.
It clears ``LOG_DROPPED``, ``LOG_TIME``, ``LOG_ARG``, ``EVENT_STATUS``,
``IRQ_ENABLE``, ``IRQ_STATUS`` and the event counters, and it restarts
``LOG_CYCLE`` at zero. Like every register, the log is served from the first
cycle after reset, and a ``LOG_POP`` read in that cycle returns zero.

Configuration
~~~~~~~~~~~~~

Every configuration register holds one field starting at bit 0, and the
bits above it read zero. A write with any bit set above the field is
refused, and so is a value outside the range that the hardware can use,
which the last column of the table gives. A refused write keeps the old
value. Every value that the column lets through is handled by the units,
so a field without an entry there accepts all its values.

Units sample the configuration during a dump and during the resume scan,
so configuration writes are refused unless the mode is IDLE and no command
is busy. ``JOURNAL_START``, ``JOURNAL_END`` and ``JOURNAL_FULL`` are the
exception: firmware moves the journal ring pointers during normal operation,
and the dump snapshots them at the freeze, so they can be written in any
mode.

======== ======================= ===== ===================== ============================
Offset   Name                    Bits  Reset                 Write refused when
======== ======================= ===== ===================== ============================
0x200    ``PG_ENABLE``           1:0   0x3
0x204    ``FAULT_WINDOW``        15:0  32                    zero
0x208    ``DEBOUNCE_WINDOW``     15:0  32                    zero
0x20C    ``IIR_SHIFT``           3:0   2                     above 11
0x210    ``V_DROPOUT``           11:0  1,024
0x214    ``CAP_COEFF``           15:0  256
0x218    ``STALE_TIMEOUT``       15:0  4,096
0x21C    ``HEALTH_INTERVAL``     31:0  0
0x220    ``HEALTH_PULSE``        15:0  256
0x224    ``HEALTH_SETTLE``       15:0  64
0x228    ``HEALTH_CURRENT``      15:0  256
0x22C    ``CAP_MIN``             15:0  0
0x230    ``CAP_MAX``             15:0  0xFFFF
0x234    ``CAP_ALARM``           15:0  0
0x280    ``SHED_BUDGET``         31:0  65,536                zero
0x284    ``QUIESCE_BUDGET``      31:0  65,536                zero
0x288    ``DRAIN_BUDGET``        31:0  4,194,304             zero
0x28C    ``JOURNAL_BUDGET``      31:0  1,048,576             zero
0x290    ``SEAL_BUDGET``         31:0  1,048,576             zero
0x294    ``SHED_MASK``           7:0   0xFF
0x298    ``ENERGY_PER_ENTRY``    31:0  0
0x29C    ``ENERGY_RESERVE``      31:0  0
0x2A0    ``GENERATION``          31:0  1                     zero
0x300    ``CHAN_ENABLE``         15:0  all channels of the   a bit at or above
                                       build                 ``CHANNELS`` is set
0x304    ``DIES``                2:0   ``DIES`` (4)          zero or above ``DIES``
0x308    ``PAGES_PER_BLOCK``     9:0   64                    zero or above 512
0x380    ``CACHE_BASE_LO``       31:0  0                     bits 9:0 not zero
0x384    ``CACHE_BASE_HI``       7:0   0
0x388    ``JOURNAL_BASE_LO``     31:0  0                     bits 9:0 not zero
0x38C    ``JOURNAL_BASE_HI``     7:0   0x01
0x390    ``JOURNAL_SIZE``        31:0  0x00100000 (1 MiB)    zero, not a multiple of
                                                             1,024, or not above both
                                                             ``JOURNAL_START`` and
                                                             ``JOURNAL_END``
0x394    ``JOURNAL_START``       31:0  0                     ``JOURNAL_SIZE`` or above
0x398    ``JOURNAL_END``         31:0  0                     ``JOURNAL_SIZE`` or above
0x39C    ``JOURNAL_FULL``        0     0
0x3A0    ``BITMAP_BASE_LO``      31:0  0x00100000            bits 9:0 not zero
0x3A4    ``BITMAP_BASE_HI``      7:0   0x01
0x3A8    ``BITMAP_LEN``          31:0  0                     above 65,536 or not a
                                                             multiple of 1,024
0x400    ``GEN_MIN``             31:0  0
0x404    ``GEN_MAX``             31:0  0xFFFFFFFF
0x408    ``SCAN_COUNT``          8:0   0                     above 256
0x40C    ``RETRY_COUNT``         3:0   0                     above 8, or an offset that
                                                             the new count puts in use
                                                             is zero or equal to
                                                             another one in use
0x41C+4k ``RETRY_OFFSETk``       7:0   0                     k at most ``RETRY_COUNT``
                                                             and the value zero or
                                                             equal to another offset
                                                             in use
======== ======================= ===== ===================== ============================

We refuse these values for the following reasons:

* The filter difference has 13 signed bits, so a shift of 12 or more rounds
  every rise to zero and the filter could never follow the voltage up.
* A zero budget would end its phase before it starts, and a zero
  ``GENERATION`` can never be above ``DUMP_GENERATION`` at ARM.
* Every DRAM read is a 1 KiB burst at a 1 KiB aligned address, so the three
  base addresses must be 1 KiB aligned.
* The journal pointers are offsets into the ring and must lie inside it.
  ``JOURNAL_SIZE`` can only be written in IDLE, and the check at its write
  keeps both pointers inside the new ring, so firmware that shrinks the
  ring moves the pointers first. With the reset pointers at zero, any size
  that is a nonzero multiple of 1,024 is accepted.
* The scan list holds 256 entries.
* The retry table holds eight offsets, and a read tries each level once.
  An offset of 0 in the used part would read the default level under
  another index, where a page is neither judged erased nor preferred as a
  copy, and two equal offsets would read one level twice.

``PG_ENABLE`` and ``CHAN_ENABLE`` accept zero. The power monitor with no
line enabled sees power good and never qualifies a fault, and the resume
scan does not read ``CHAN_ENABLE``, so both are of use outside a dump. ARM
refuses a zero in either (``CFG_OK`` below).

The retry table is ``RETRY_OFFSET1`` to ``RETRY_OFFSET8`` at 0x420 to
0x43C, k from 1 to 8. The offsets *in use* are ``RETRY_OFFSET1`` to
``RETRY_OFFSETn`` with n = ``RETRY_COUNT``. An offset is an 8-bit two's
complement value in the flash channel's units, so -6 is written as
0x000000FA, and 0xFFFFFFFA is refused like any value with a bit above its
field. An offset that is not in use can be written with any value. Because
the checks look at the offsets in use, firmware that rewrites the table
sets ``RETRY_COUNT`` to 0 first, writes the offsets and writes the count
last. Like the other resume settings, the table is written only in IDLE. A
write during RESUME completes with PSLVERR and keeps the old value, so a
scan always uses the table that stood when it was commanded.

The 40-bit DRAM addresses are split into a low word and an 8-bit high word,
so the journal ring starts at 0x1_0000_0000 and the bitmap at 0x1_0010_0000
after reset. Each half is written on its own. A ``HEALTH_INTERVAL`` of zero
turns the periodic health test off, and a ``STALE_TIMEOUT`` of zero turns
the stale check off. The other fields are described in the interface
specification.

Note that ``JOURNAL_START == JOURNAL_END`` means an empty ring unless
``JOURNAL_FULL`` is set, and a dump can freeze between any two APB writes.
When the end catches up with the start, firmware should write
``JOURNAL_FULL = 1`` before it writes ``JOURNAL_END``, and when the start
moves on it should write ``JOURNAL_START`` before it clears
``JOURNAL_FULL``. The flag is ignored while the pointers differ, so this
order keeps the snapshot correct.

Configuration check
~~~~~~~~~~~~~~~~~~~

``STATUS.CFG_OK`` is high when ``CHAN_ENABLE`` and ``PG_ENABLE`` are both
not zero, and the sequencer refuses ARM with ``BAD_CONFIG`` when it is low.
Every other condition that a dump needs of a single register is kept by the
write checks above. The reset values pass. ``CFG_OK`` follows a
configuration write one cycle later, which is always before the next APB
transfer can start.

Commands
--------

A write of ARM (0), RELEASE (1) or RESUME (2) to ``CMD`` sends the command
to the sequencer and sets ``CMD_STATUS.BUSY``. The sequencer answers each
command with a status, which is stored in ``CMD_STATUS.STATUS`` and clears
``BUSY``. ``CMD_STATUS.CMD`` holds the command written last, and the status
field keeps the previous answer until the new one arrives. A refused command
is answered with its status and also logs ``CMD_REFUSED``.

==== ================ ====================================================
Code Status           Meaning
==== ================ ====================================================
0    ``OK``           command accepted
1    ``BAD_MODE``     the mode does not allow the command
2    ``BAD_CONFIG``   ``CFG_OK`` low at ARM, or ``GENERATION`` not above
                      both ``DUMP_GENERATION`` and ``RESUME_NEWEST``
3    ``EMPTY_POOL``   the block pool is not valid at ARM
4    ``POWER_NOT_OK`` power not qualified good at ARM
5    ``NOT_READY``    the entry table sweep after reset has not finished
==== ================ ====================================================

A typical ARM after reset loads the pool through the pool window, sets
``GENERATION``, writes 0 to ``CMD`` and polls ``CMD_STATUS`` until bit 31
is clear. A read of 0x00000000 then means the block is armed. A reset
clears ``CMD_STATUS`` to that value as well, so firmware that resets the
block while a command is busy reads the mode in ``STATUS`` instead.
Repeat dumps take generations above ``GENERATION`` on their own, so the next
ARM must use a generation above ``DUMP_GENERATION`` and above every
generation still on flash. ARM accepts 0xFFFFFFFF, because a first dump
with that generation is sealed and resumed like any other. Only its repeat
dumps are refused, since they would wrap, and every repeat dump of a chain
takes one generation whether or not it adds a link. Generations never wrap,
so once a dump with generation 0xFFFFFFFF has entered DRAIN, or a resume has
seen one, every ARM is refused with ``BAD_CONFIG`` and admission stays
closed. Firmware recovers by erasing the dump area and resetting the block,
which clears ``DUMP_GENERATION`` and ``RESUME_NEWEST``.

Pool window
-----------

The pool window holds the pre-erased blocks that a dump may use, per die, in
the order they are used, and up to four reserve blocks, at least two of them
on different enabled dies, for retargets and the seal. Words are at byte
address 0x4000 + 4w. Channel c and die d are numbered as on the flash ports,
with d from 0 to 3 in both builds.

=============== ============================ ================================================
Word w          Name                         Contents
=============== ============================ ================================================
(4c + d)16 + k  ``POOL_BLOCK``               [11:0] k-th block of the pool of channel c,
                                             die d, k from 0 to 15
1,024 + 4c + d  ``POOL_COUNT``               [4:0] number of blocks in that pool, 0 to 16
1,088 + r       ``POOL_RESERVE``             reserve block r, r from 0 to 3: [31] valid,
                                             [19:16] channel, [13:12] die, [11:0] block
=============== ============================ ================================================

Words of channels at or above ``CHANNELS`` and words from 1,092 onward are
refused. A write is also refused when it sets a bit outside the fields of
its word, a ``POOL_COUNT`` above 16, or a reserve channel at or above
``CHANNELS``, whether or not the valid bit is set. For example, the third block of channel 2, die 1 is word
(4 x 2 + 1) x 16 + 2 = 146 at byte address 0x4248, and that pool's count is
word 1,033 at 0x5024. The flash queue checks the pool contents at ARM
(``EMPTY_POOL``), not at the write.

Scan window
-----------

Every word of 0x8000 to 0xFFFF is forwarded to the resume engine, except
for the refused writes below. Words not listed read as zero and ignore
writes.

============================ ======================================================
Window word                  Contents
============================ ======================================================
0 to 255                     scan list entry k: [19:16] channel, [13:12] die,
                             [11:0] block. ``SCAN_COUNT`` entries are used, in
                             order. A write that sets a bit outside these
                             fields or a channel at or above ``CHANNELS`` is
                             refused.
1024 + i, i < ``MAX_PAGES``  level word of manifest entry i: [3:0] level at which
                             the copy decoded, 0 for the default level and k for
                             ``RETRY_OFFSETk``, and [15:8] the offset of that level
                             as the table stood for the RESUME. It reads as zero
                             whenever manifest entry i does.
4096 + i, i < ``MAX_PAGES``  manifest entry for sequence number i of the chosen
                             generation: [31] valid, [30:28] page type, [27] page of
                             an earlier link of the chain, [26:0]
                             flash address (``flash_addr_t``: [26:23] channel,
                             [22:21] die, [20:9] block, [8:0] page). Entries above
                             N and pages flagged not placed read as zero. Entry N
                             is the seal copy used. The manifest reads as zero
                             while resume is busy. Every entry and level word
                             reads as zero before the first RESUME and after
                             one that found no valid dump.
============================ ======================================================

Requests that meet
------------------

APB transfers are served one at a time, so the cases below are between a
transfer and the rest of the block.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - configuration write while a command is busy
     - refused with PSLVERR and the value kept, so a command always sees the
       configuration as it stood when ``CMD`` was written
   * - configuration write in the cycle the mode leaves IDLE
     - the mode of the setup cycle decides, and a write accepted in that
       cycle takes effect
   * - write that ends the chain in the cycle a fault is qualified in IDLE
     - the write is accepted as above, and the order is free: the fault may
       start its repeat dump or start nothing
   * - ``CMD`` write while the previous command is busy
     - refused with PSLVERR, and the pending command is not affected
   * - ``CMD`` write whose setup cycle meets the sequencer's answer
     - refused, because ``BUSY`` clears one cycle after the answer
   * - W1C write to ``EVENT_STATUS`` or ``IRQ_STATUS`` in the cycle a new
       event sets the same bit
     - the new event wins and the bit stays set
   * - write to ``EVENT_COUNTe`` in the cycle event e pulses
     - the count becomes 1
   * - ``LOG_POP`` read whose setup cycle meets an event entering the log
     - both happen. The pop sees the log as it stood at the start of the
       cycle, so a pop of an empty log reads empty and the new entry waits
       for the next pop. A pop of a full log frees its place in the same
       cycle, so the new entry is taken and nothing is dropped.
   * - write to ``LOG_DROPPED`` in a cycle with drops
     - the count becomes the number of drops of that cycle
   * - pulse of event e in the cycle its pending pulse enters the log
     - the new pulse becomes pending and nothing is dropped
   * - window access while the unit is busy
     - PREADY stays low until the unit accepts the request and answers it
   * - journal pointer write in the cycle of the freeze
     - the pointer changes at the end of the setup cycle, and the snapshot
       takes whatever the register holds in the freeze cycle
