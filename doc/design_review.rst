Design review
=============

Each case below was worked through the design and broke an earlier form of
it. The cases cover operations that meet on the same state, full queues,
errors and resets in the middle of an operation, and recomputed budgets.
Every row gives the failing case, its severity, the fix that the
specification carries and the test or run that covers it.

The status column says where the covering test stands. ``passes`` means the
test runs in ``make test`` and passes. ``passes (proof)`` means the rule is
proven in ``make formal``, because no top-level test can reach the case.

Dump and resume
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 1
     - The energy budget reloaded at every class counts the in-flight pages
       twice, so with aged capacitors the reserve is spent and the seal lost.
     - high
     - The budget is loaded once at DRAIN start and carried across classes.
       The live check also subtracts the energy of dumped entries whose pages
       have not completed.
     - top ``energy`` (falling ramp, all classes)
     - passes
   * - 2
     - A seal (or data page) whose program failed still decodes in pass 1.
       Resume takes it, its full read fails and the whole generation is lost.
     - high
     - Up to four seal copies are tried in scan order, a page is retargeted
       at most 3 times, and a data copy counts only when its CRC matches the
       seal's list.
     - top ``resume_failed_copy``
     - passes
   * - 3
     - A program failure near the pool limit leaves no place for the seal and
       SEAL waits forever.
     - high
     - A reserve of two blocks on different dies, checked at ARM, is kept for
       retargets and the seal. Abandoned pages leave the free count at once.
       A page that cannot be placed skips its entries, truncates the journal
       or ends the dump with seal-failed status.
     - top ``min_pool`` (failures in JOURNAL and on the seal, and a pool
       with no room for the journal)
     - passes
   * - 4
     - Entry status and the resume page table survive from one dump or
       candidate to the next, so a second seal invents persisted entries.
     - high
     - ckpt clears its entry status at every dump start, resume clears its
       page table before each candidate, and the internal status has a
       separate pending code.
     - top ``two_dumps`` and ``resume_fallback``
     - passes
   * - 5
     - A flush that finishes between the fault and the freeze removes an
       entry that the dumped journal does not map, so it is lost.
     - high
     - Flush events are held with ready low from the fault until the block is
       armed or idle again, so every entry listed at the fault is dumped.
     - top ``flush_at_fence`` in FENCE, SHED and QUIESCE
     - passes
   * - 6
     - Two copies of one host address in different classes replay in the
       wrong order because class 0 drains first.
     - medium
     - Every insert is stamped with a 32-bit acknowledgment number carried in
       the page header.
     - top ``flush_at_fence`` (same host tag in two classes)
     - passes
   * - 7
     - A second fault after a seal with skipped entries is ignored and the
       skipped entries are lost.
     - medium
     - A fault in SEALED or IDLE after an incomplete dump starts a repeat dump
       with the next generation in the space left.
     - top ``repeat_dump`` (return in DRAIN, then a second fault in SEALED)
     - passes
   * - 8
     - A fault during RESUME leaves reads in flight, so a later RESUME takes
       a stale page.
     - medium
     - Resume discards returning data until the flash queue and decoders are
       empty before it enters IDLE.
     - top ``resume_stop`` (stops in pass 1, the seal check and pass 2, then a second RESUME)
     - passes
   * - 9
     - A glitch just shorter than the window is sampled low W times and
       qualifies.
     - medium
     - Qualification needs W + 1 low samples, compares the counter's next
       value and registers the result.
     - top ``glitch`` and ``fence_latency``
     - passes
   * - 10
     - Two chunk buffers cannot hold one chunk per 264 cycles, and a
       one-cycle Berlekamp-Massey iteration misses 320 MHz.
     - medium
     - Three chunk buffers, Berlekamp-Massey at up to two cycles an
       iteration, correction applied on readout.
     - ``test-bchdec`` throughput (264.0 cycles a chunk) and ``make synth``
       (no negative setup slack at the slow corner before placement). The
       decoder's four layout blocks are routed and pass (``make pnr
       UNIT=psb_bchdec_syn``, ``psb_bchdec_bm``, ``psb_bchdec_chien`` and
       ``psb_bchdec``, +213.7, +1,145.5, +809.3 and +330.6 ps setup at WC)
     - passes
   * - 11
     - 2,000 full-size power-cut trials take hours.
     - high
     - The trials run on dumps of a few pages with a short program time and
       a preloaded previous generation, across the cores. The full-size dump
       runs once at the target settings.
     - ``power-cut`` (2,000 trials outside ``make test``, all 2,000 agree
       on the release RTL and testbench) and its 50-trial subset
       ``power_cut_short`` in ``make test``
     - passes
   * - 12
     - A 2-bit-wide status RAM stretches the seal transfer to about 11,000
       cycles.
     - low
     - ckpt's status and CRC memories are read 64 bits wide.
     - ``measure-dump`` (2,189 pages sealed 2,499,114 cycles after the fault)
     - passes
   * - 13
     - A 4 KiB read buffer per lane allows only four bursts in flight.
     - low
     - 8 KiB per lane, enough for a DRAM latency of about 900 cycles.
     - ``measure-dump`` at 600-cycle DRAM latency
     - passes
   * - 14
     - Write tags refused during an aborted sequence are never freed and
       admission stalls.
     - low
     - Every completion, granted or refused, and every abandon frees its tag.
     - top ``fence_cases`` (repeated fault and return with writes in flight)
     - passes
   * - 15
     - A flush done accepted after the fence lets the front end reuse a
       still-listed entry for an unacknowledged write, which is then dumped
       under the old host tag.
     - high
     - Flush events wait with ready low from the fault on, and an entry may be
       reused only after its flush done was accepted. Quiesce does not wait
       for them.
     - top ``flush_at_fence``
     - passes
   * - 16
     - A repeat dump with little space or energy left is selected over the
       earlier, much more complete generation.
     - high
     - A repeat dump extends the previous one into a chain. It inherits the
       entries and data pages that the previous dump holds, dumps only what
       was skipped, and its seal lists up to four links (first sequence
       number, generation), so resume reaches the pages of every link.
     - top ``repeat_dump``, ``repeat_cut`` (cuts in a repeat dump's data
       pages, in its tag pages and before its seal), the repeat trials of
       ``power_cut`` (cuts anywhere in the repeat dump), and ``repeat_chain``
       and ``repeat_recharged`` over a full cache
     - passes
   * - 17
     - One page that cannot be placed makes resume reject the whole dump.
     - high
     - The seal carries one bit per page number for pages never placed, and
       resume accepts their absence.
     - top ``resume_unplaced``
     - passes
   * - 18
     - ARM is accepted while a fault qualified in IDLE is still present, and
       no dump follows.
     - high
     - ARM is refused unless power is qualified good, and a fault is only
       qualified from good, so a repeat dump needs a new qualification after
       a return.
     - top ``fence_cases`` (ARM refused after reset and after a fault in IDLE)
     - passes
   * - 19
     - After power-up nothing tells which host addresses were skipped,
       because host tags exist only in data page headers.
     - medium
     - Every dump writes ``ENTRIES / 1,024`` tag pages with the host tag and
       stamp of every listed entry before the seal. They are charged in the
       energy reserve and kept room for by the space rule and ARM's pool
       check.
     - top ``tag_pages``, ``large_tag_pages`` and ``repeat_cut`` (cut inside
       the tag pages of a repeat dump)
     - passes

Repeat dumps and tag pages
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 20
     - A repeat dump on a nearly used-up pool, or with few sequence numbers
       left, cannot place its journal and tag pages, yet its seal displaces
       the earlier dump's complete journal and tag pages.
     - high
     - At its freeze a repeat dump goes on only when the ordinary pool pages
       and the sequence numbers left cover its journal, bitmap, tag pages and
       seal. Otherwise it writes nothing and logs ``REPEAT_REFUSED``. Journal
       pages are issued only while the bitmap and tag pages keep their room,
       ARM's pool check counts the bitmap and tag pages, and tag pages may
       use the reserve blocks.
     - top ``repeat_cases`` (repeat on a used-up pool) and ``min_pool`` (no
       room for the journal)
     - passes
   * - 21
     - Dump G is sealed, the seal of repeat G + 1 is not placed, and a third
       fault starts G + 2, which is cut off. Resume tries G + 2 and G + 1,
       neither has a seal, and G is lost.
     - high
     - A fault after a dump whose seal was not placed ends the chain when an
       earlier dump of the chain has a placed seal (``REPEAT_REFUSED``).
     - top ``repeat_cases`` (seal not placed in a repeat, then a third
       fault)
     - passes
   * - 22
     - The freeze rule (clear the entry status, restart the numbering) reads
       as applying to a repeat dump too, which would drop the inherited
       entries.
     - medium
     - The freeze text names the repeat dump's exception, and the mode table
       shows how a repeat dump enters SHED.
     - top ``repeat_chain`` and ``repeat_cases``
     - passes
   * - 23
     - Power returns in JOURNAL and a fault qualifies in SEAL, or a fault
       stops a RESUME after an incomplete dump. The fault is dropped, power
       is then not good, and no repeat dump can ever start.
     - medium
     - A fault in DRAIN, JOURNAL, SEAL or RESUME is remembered until a
       return, and starts the repeat dump when the mode enters SEALED or
       IDLE.
     - top ``repeat_cases`` (fault in SEAL after a return, fault during
       RESUME)
     - passes
   * - 24
     - After RELEASE firmware erases the chain's blocks and loads a new pool.
       A fault before ARM starts a repeat dump whose seal lists erased pages.
     - medium
     - Any configuration or pool-window write other than the journal
       pointers ends the chain, and firmware keeps the chain's blocks until
       then.
     - top ``repeat_cases`` (pool write after RELEASE, then a fault)
     - passes
   * - 25
     - A data page of G that was not placed keeps every later link
       incomplete, so each further fault writes a repeat dump with no data
       until the pool runs out.
     - low
     - Only a dump's own skipped entries, truncated journal, own pages not
       placed and failed seal make it incomplete.
     - top ``repeat_cases`` (not-placed page in G, complete G + 1)
     - passes
   * - 26
     - ARM with a generation at or below one still on flash lets resume pick
       the old chain and return old data.
     - low
     - ARM is refused with ``BAD_CONFIG`` unless ``GENERATION`` is above
       ``DUMP_GENERATION`` and ``RESUME_NEWEST``, the newest generation
       resume's pass 1 saw.
     - top ``repeat_cases`` (ARM with a stale generation after a resume)
     - passes

DRAM read turns
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 27
     - A read of lane 0 waits with ARREADY low when lane 1 starts asking.
       AXI4 holds ARID, so the reads go 0, 0 although both lanes asked,
       which breaks a rule that the lanes alternate whenever both ask.
     - high
     - The lane is chosen in the cycle that ARVALID rises or at a handshake
       with a further read. A lane that starts asking later waits for the
       following read.
     - top ``large_read_turns``
     - passes
   * - 28
     - A free unit is not defined. With 8 empty units and a long DRAM
       latency a lane could issue 16 reads into its 8 KiB buffer.
     - medium
     - A unit is reserved at the read's issue and freed when the encoder
       has taken its last word, so a lane has at most 8 reads outstanding.
     - the DRAM model checks 8 reads a lane in every top-level test
     - passes
   * - 29
     - After a long stall the reads need not alternate. A lane whose next
       page is a tag page asks for nothing, and a lane whose channel holds
       its stream stops asking once its buffer fills.
     - medium
     - The example names its conditions: both lanes on pages with at least
       8 bursts left, ARREADY low until both buffers are empty and then
       high. Only then do 16 reads alternate.
     - top ``large_read_turns``
     - passes
   * - 30
     - The first tie after reset has no previous read to turn from.
     - low
     - A reset gives the turn to lane 0. A tie before any read has been
       issued since the reset goes to lane 0, and every later tie goes to
       the lane that did not get the previous read, also when it is the
       first tie since the reset.
     - formal ``rdma-turn`` (k-induction at depth 8 on ``psb_rdma`` with two
       lanes, passes) and ``rdma-cover`` (reaches a tie before the first
       read and a tie after a read of each lane, passes). Top
       ``large_first_tie`` (ARREADY always high, 83 setups of data, journal
       and bitmap pages, each from a reset) fails. The design's fq hands the
       first page after a reset to lane 0, which asks first, so no setup has
       made both lanes ask in the cycle that ARVALID first rises. The
       specification does not say which lane takes a page. The failing
       test stays in the suite and in the README's known issues.
     - passes (proof)
   * - 31
     - R beats of reads issued before a reset arrive after it, since DRAM is
       not reset with the block. Their owner and their RRESP are undefined.
       Once the block reads again on the same ARID, an old beat would be
       taken as data of the new read.
     - medium
     - Beats with no read outstanding for their RID are dropped, poison
       nothing and log no ``DRAM_ERROR``. A reset of the block alone
       requires the SoC to reset the interconnect's read path with it or to
       hold the reset until every read has returned, and an old beat after
       a new read on its ARID is outside the specification. The DRAM model
       reports a new read on an ID that still owes old beats as an error.
     - top ``reset_stale_reads`` (reset in DRAIN with six reads out, their
       beats answered with errors after it, one of them waiting at the end
       of the reset). The DRAM model returns such beats after every reset
       with reads out, so the power-cut trials meet them too.
     - passes

Abort registers
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 32
     - A return in the freeze of a repeat dump aborts it, but the ``DUMP_``
       registers already show the empty new dump and ``DUMP_GENERATION``
       reads G + 1, so firmware loses sight of the chain.
     - medium
     - Every ``DUMP_`` register changes only while a dump is in DRAIN,
       JOURNAL or SEAL, and ``DUMP_GENERATION`` is the last dump that entered
       DRAIN.
     - top ``repeat_freeze_return``, ``repeat_idle_return``
     - passes
   * - 33
     - The abort paragraph sends every abort to ARMED with admission open,
       while a repeat dump returns to SEALED or IDLE with admission closed.
     - medium
     - A first dump returns to ARMED and a repeat dump to the mode it
       started from. The mode table lists both.
     - top ``repeat_freeze_return``, ``repeat_idle_return``
     - passes
   * - 34
     - After an aborted repeat dump from IDLE, a second fault reads the
       aborted dump as the last one, which has no seal and so is not
       incomplete, and starts nothing. The skipped entries are never retried.
     - medium
     - A dump aborted before DRAIN or refused does not count as a dump. The
       chain, the repeat trigger, ``STATUS.INCOMPLETE`` and ``SEAL_FAILED``
       keep describing the last dump that entered DRAIN.
     - top ``repeat_idle_return`` (a repeat dump after the aborts)
     - passes
   * - 35
     - A return qualified in the freeze cycle meets a room refusal or a
       journal truncation decided in the same cycle, and the events logged
       are not defined. A chain-ending configuration write meets a fault in
       IDLE in one cycle.
     - low
     - The abort wins, and the logging of the events decided in that cycle
       is free. For the write the order is free and the write is accepted.
     - top ``freeze_refusal`` and ``freeze_journal_cut`` (returns one cycle
       apart across the freeze), ``chain_write_fault`` (the write's setup
       cycle from 14 cycles after the fault to one cycle before it)
     - passes

Pass 2 reads
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 36
     - A fetch slot that is freed when fq takes the read lets pass 2 end
       while the last page is still in a decoder. The fall-back's seal copy
       then meets that page's verdict. A copy whose read has passed its last
       beat but has no verdict yet would not make the walk wait, so a second
       copy is read and may be counted as a conflict.
     - high
     - A page holds its slot from the trailer verdict that made it wanted until
       its own verdict, and pass 2 ends only when no slot is held. The walk
       across all dies keeps both rules and changes the rest: a die has one
       read outstanding from request to verdict, so a wanted copy's full read
       is its die's next read, every wanted copy is read in full, and pass 2
       ends, and a fall-back starts, only once the walk has ended and every
       verdict of the pass is in. A second copy is therefore read by rule and
       counted from the set of reads, not from which verdict came first.
     - top ``large_resume_copies`` (a failing and a passing copy of two pages
       on every channel, ahead of the dump in the scan). The test now checks at
       the ports, where it read the slots inside resume before: each die's
       reads follow the model's walk, every wanted copy is read in full right
       after its trailer, and the result, manifest and counters are the
       model's. Pass 2 read 224 trailers and 61 pages in full in 138,006 cycles
     - passes
   * - 37
     - The pages of one scan list entry sit on one channel, and page reads
       of one channel go one at a time. A dump whose blocks hold many pages
       fills the slots with one channel's pages and runs pass 2 at about the
       speed of one decoder.
     - medium
     - None in release 1.0, which walked one entry at a time. The walk across
       all dies removes the limit. Every die walks its own entries, and a read
       is bound to a free decoder when its first beat reaches the head of its
       channel, so pages of different dies keep both decoders busy. A single
       die still reads one page at a time, and a dump held by one die runs at
       that die's pace.
     - top ``large_resume_deep_blocks`` (the dump of 42 pages in two blocks of
       24 on two channels, then in one block of 48, each result as the model
       predicts and pass 2 within its bound at the ports). Pass 2 took 109,133
       cycles against 331,551 with two blocks (153,719 in release 1.0) and
       186,728 against 505,583 with one (182,120), the second being one die's
       chain of reads. ``measure-resume-fast`` and ``measure-resume-slc``
       resume the full-size dump. Pass 2 read 2,188 pages in full in
       4,725,662 cycles at a read time of 40 and 4,747,866 at 8,000, where
       the pages alone take 4,664,816 cycles of two decoders' input and
       release 1.0 took 9,280,898 and 43,721,930
     - passes
   * - 38
     - After the walk's channel condition lapses, a page of the walk's own
       block can be read, and the walk's next trailer read on that die then
       waits for the whole page and its status. The claim that the condition
       keeps trailer reads from queueing behind pages was too broad.
     - low
     - The walk across all dies makes the wait a rule. In pass 2 a wanted
       page's full read is its die's next read after its trailer, and the die's
       next trailer read follows that page's verdict and is commanded after its
       status, since a die has one read between command and status.
     - top ``resume_read_order`` (a whole dump in one block of one die). In
       each of two RESUMEs 14 trailer reads follow a full read of their block,
       one for each page of the dump, and the port check of every resume test
       rejects a read commanded before the status of the read before it on its
       die
     - passes
   * - 39
     - Between two pages each decoder waits for the flash read time and the
       command latency, so its use stays below one.
     - medium
     - Stated as a limit in release 1.0. With the walk across all dies the
       pages of several dies are in flight at once, so one die's read time
       overlaps another's page at the decoder, and the limit is gone where the
       dump spans dies.
     - top ``large_resume``, which fails if pass 2 takes as long as one decoder
       alone would. Its first scan read 76 pages in full in 171,004 cycles of
       pass 2, where one decoder's input alone needs 319,808 (1.87 times as
       long). The full-size figures are in ``doc/results.rst``
     - passes
   * - 40
     - A page read whose status comes late blocks fq's one page holding
       register with the next page for its die, so the other decoder waits
       far longer than 64 cycles. The count of 64 had no start.
     - medium
     - A page read stays open until its status. The walk across all dies
       replaced fq's page holding registers with a table of one place per die,
       so a read that waits for its die's status holds only its own die. A read
       is bound to a decoder when its first beat is at its channel head, and
       the first beat waits there only while every decoder has a read of its
       kind bound, apart from cycles with trailer beats of that decoder, within
       394 cycles.
     - ``a_first_beat_wait`` in ``psb_fq_read``, which checks that rule in
       every top-level test, and the port check of every resume test, which
       fails a first beat held more than 394 cycles at its channel head with a
       decoder of its kind free. The port check leaves out every cycle in which
       a trailer read is between its first and last beat, more than the rule
       does (README, known issues). ``a_decoder_fed`` left with the fetch logic
       it checked
     - passes
   * - 41
     - After a stop, a page read held in fq behind a late status is
       commanded once the channels and decoders look empty and the mode is
       already IDLE, so a new RESUME meets its codewords.
     - high
     - The stop ends only when fq holds no read and none is offered, every
       commanded read has returned its last beat and its status, and the
       decoders and checkers are empty. With the walk across all dies fq holds
       a read for each die, so from the cycle after the fault pulse it shows no
       new command and drops every read it has not shown, and at most
       ``CHANNELS`` + 1 read commands follow the pulse.
     - top ``large_resume_stop`` (fault once two full reads have beats in
       flight at the ports, then a full RESUME as the model predicts). At the
       ports no read was commanded after the fault pulse (the limit is 17),
       every read had its last beat and status before ``RESUME_STOPPED``, and
       none was commanded in the 20,000 cycles after it. ``large_stop_at_take``
       (row 61) puts the fault at a channel taking one of two ready reads
     - passes
   * - 42
     - A program or read in flight at a reset can return its status or
       beats after it, and a later resume read with the same tag takes them
       for its own.
     - medium
     - The channel controllers must be reset with the block, stated for every
       operation under Clock and reset. The channel model drops its queues at
       reset. Unchanged by the walk across all dies.
     - top ``large_resume_reset`` (reset once two full reads have beats in
       flight at the ports, an access in the first cycle after it, then a full
       RESUME checked at the ports and against the model),
       ``large_reset_dump``, ``power_cut_short``. The setup now waits on the
       port record, where it read the decoders' state before
     - passes
   * - 43
     - Several rules were open to two readings: the scan read's decoder
       pointer at RESUME, a full read still inside a decoder while the next
       enters, the walk's entry between two entries, a read status with fail
       set, the port at which a trailer's first beat is seen, and the bound
       on the new waits.
     - low
     - Each was stated in release 1.0. The walk across all dies removed the
       scan read, its decoder pointer and the walk's channel, so those rules
       are gone. A read is now bound to a decoder at its channel head, a
       decoder with nothing bound first, the lowest-numbered among equals, and
       one circular pointer over the channels for each kind. The limit of one
       full read and one trailer read on a decoder's input stays, a trailer
       codeword still goes between two codewords of a page, and the fail bit of
       a read status is still ignored.
     - top ``resume_read_order`` (every read status of the first RESUME has the
       fail bit set, and a second RESUME follows without a reset, both as the
       model predicts). ``a_codeword_alone``, ``a_one_full_read``,
       ``a_trailer_first``, ``a_kind_owner``, ``a_full_preference`` and
       ``a_trailer_preference`` in ``psb_fq_read`` run in every top-level test,
       and ``large_resume_decoder_edges`` checks the binding at the ports (row
       57). ``a_scan_decoder``, ``a_walk_chan`` and ``a_walk_lapse`` left with
       the logic they checked
     - passes
   * - 54
     - The pass 2 bound counted from the page table write of the seal's
       entry to the end of the pass, neither of which a testbench sees at a
       port or register.
     - medium
     - Counted from the first command of the pass taken at its channel port.
       The walk across all dies gives a new bound, for pass 1 as well as pass
       2, which ends at the first command of the seal check or at
       ``RESUME_DONE``, with an end term of V + 10.
     - the port check of every resume test, which takes each pass from the
       commands and ``RESUME_DONE`` at the ports, computes its bound from the
       reads of each die and fails a pass above it where the channels never
       pause. In ``large_resume_deep_blocks`` pass 2 took 109,133 and 186,728
       cycles against 331,551 and 505,583
     - passes
   * - 55
     - After a fall-back there are two pass 2 runs with a seal check
       between them, and a bound read as one window over both can be
       exceeded legitimately (22 trailer reads, a page and four seal copies
       at 8,000 cycles of read time).
     - medium
     - Each pass 2 is bounded on its own, with its own reads. The pass of G
       ends at the command of G - 1's first seal copy, and the seal check is
       not counted. Under the walk across all dies the end term is V + 10 for
       every pass, since the fall-back waits for every verdict of G.
     - top ``large_fallback_bound``. The seal of generation 5 passes and one of
       its pages fails in place, so its pass 2 ends in a fall-back to
       generation 4, whose first seal copy fails. At the ports the pass of
       generation 5 took 52,631 cycles against its bound of 131,399 (47 trailer
       reads and 23 pages), and that of generation 4 took 44,661 against
       122,871 (47 trailer reads and 19 pages). The 8,874 cycles of the seal
       check between them are not counted. When the seal of generation 5 fails
       instead, generation 4 has the only pass 2, and it took 44,661 cycles
       against 122,871
     - passes
   * - 56
     - A verdict does not wait for the read's status, so with a slow status
       a trailer read of pass 1 or a page read of pass 2 is still open when
       a seal copy is read, and pass 2 can end with a page read open. Two
       claims said otherwise.
     - medium
     - The verdict stays independent of the status. The seal copies are alone
       only between command and last beat, a fall-back's seal copy can meet a
       read that waits for its status, and a RESUME with a result, like a stop,
       ends only once every status is in. With the walk across all dies a die's
       next read waits for its own status, and no other die waits for it.
     - top ``large_slow_status``, the layout of ``large_fallback_bound`` with
       every read status held 2,000 cycles past its last beat. At the ports 40
       of the 47 trailer reads of pass 1 are commanded while a read of another
       die waits for its status, and the first seal copy of generation 4 is
       commanded while two page reads of generation 5 wait 1,033 and 1,882
       cycles for their statuses. No read is beside a seal copy between its
       command and its last beat, and ``RESUME_DONE`` pulses 4 cycles after the
       last status. Each of the 40 full reads that another read of its die
       follows is followed only after its status. ``a_seal_alone`` in
       ``psb_resume_scan`` holds in every test. ``a_open_channels`` and
       ``a_open_matches`` left with the fetch logic they checked
     - passes
   * - 57
     - A page read counted as open from its pick, but resume sees it open
       only from the next cycle, and its close was not given in port terms.
       A scan read offered one cycle after a pick, or just after a status,
       had no defined decoder.
     - low
     - The walk across all dies has no scan read and no choice of decoder at
       the request. A read is bound to a decoder in the cycle its first beat is
       at the port with the read at the head of its channel's order, as row 43
       gives.
     - top ``large_resume_decoder_edges``, rewritten to the binding rule. A
       dump in two blocks of eight pages on two dies of one channel is read in
       full while four dies of a second channel walk empty blocks. Each trailer
       read whose beats come while a page flows must take the decoder with
       nothing bound, as its beats show beside the page's. The runs vary the
       second channel's read time and the start phase until trailer reads have
       come at the start of a page (2), at its end (3) and in the first cycle
       after the trailer read before them (6). Two runs checked 119 and 116
       trailer reads beside a page, each result as the model predicts
     - passes
   * - 58
     - The bound used one read time R where channels or read types differ,
       and had the status handshake the wrong way round.
     - low
     - R is the largest read time of the channels the pass reads, for both read
       types, and the channel offers each status as soon as its read time
       allows. Unchanged by the walk across all dies.
     - top ``large_resume_read_times`` (a dump of 42 pages on three channels
       that read in 42, 242 and 642 cycles at the ports). Pass 1 took 11,458
       cycles against 27,435 and pass 2 105,472 against 269,823, both bounded
       at the largest read time
     - passes
   * - 59
     - The example's 16 trailer reads hold only with 16 pages per block,
       and the text did not say that pass 2 ends a block at its first erased
       page.
     - low
     - The example of the walk across all dies is the full-size dump, with 34
       pages in each block and the 35th trailer read erased, and an entry ends
       at its first erased page or after its last page, in both passes.
     - top ``large_resume_deep_blocks`` (N + 2 trailer reads with blocks of 24
       and 48 pages, the last being the erased page after the seal, each die's
       reads compared with the model's walk at the ports)
     - passes
   * - 60
     - A trailer read on another die of the walk's channel is commanded at
       once after a lapse, but its beats wait behind the page picked in the
       lapse. The text mentioned only the same die.
     - low
     - Both cases were stated in release 1.0. With the walk across all dies the
       dies of one channel walk side by side, so a trailer read waiting behind
       another die's full read on its channel is the normal case, and the bound
       charges it to the channel (Q(c)).
     - top ``large_resume_lapse_die``, rewritten (pages in blocks of four on
       the four dies of one channel, between blocks on two other channels). In
       pass 2, 20 trailer reads were commanded while a full read of another die
       of their channel was between its command and its last beat, and each got
       its beats after that read's last beat. Pass 2 took 73,666 cycles against
       its bound of 137,839, and the result is the model's. The same die is row
       38
     - passes

Budgets and generations
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 44
     - A repeat dump after a first dump near 0xFFFFFFFF takes the previous
       generation plus one and wraps to 0, so the chain's link generations
       no longer increase and resume rejects its seal.
     - medium
     - A repeat dump starts only while ``DUMP_GENERATION`` is below
       0xFFFFFFFF. At 0xFFFFFFFF the fault logs ``REPEAT_REFUSED`` and the
       chain stays as sealed. ARM still accepts 0xFFFFFFFF.
     - top ``generation_wrap``
     - passes
   * - 45
     - The specification left four budget corners open: the cycle a budget
       counts from, an acknowledgment or the end of a phase in the expiry
       cycle, ``JOURNAL_TRUNC`` after a JOURNAL expiry, and the
       ``JOURNAL_TIMEOUT`` argument when a journal page goes out in the
       expiry cycle. DRAIN and SEAL also logged a time-out when their last
       cycle was the expiry cycle, unlike SHED, QUIESCE and JOURNAL.
     - low
     - One rule for every phase: cycle 0 is the first cycle of the mode, the
       budget expires in cycle B, a phase that ends on its own by then logs
       nothing, and the time-out pulses in cycle B + 1.
     - top ``budget_edges`` (SHED, QUIESCE, DRAIN and JOURNAL one and two
       cycles around the end), ``budget_shed``, ``budget_quiesce``,
       ``budget_drain``, ``budget_journal``, ``budget_seal``
     - passes
   * - 46
     - A JOURNAL budget that expires while only bitmap or tag pages are left
       marks the journal truncated although every journal page was issued,
       so the dump counts as incomplete and the next fault starts a repeat
       dump. A journal page could also still be issued up to three cycles
       after the time-out, outside its argument.
     - medium
     - The expiry stops journal pages in its own cycle, and the journal is
       marked truncated only when a journal page is left out. The time-out
       and ``JOURNAL_TRUNC`` then carry the sequence number of the first
       bitmap or tag page.
     - top ``budget_journal`` (cut in the journal and in the tag pages),
       ``budget_edges``
     - passes
   * - 47
     - Holding the block's reset until the old reads have returned cannot
       work, because RREADY is low in reset and the beats are never taken.
     - high
     - The option is gone. The SoC resets the read path with the block or
       delivers every old beat within ``ENTRIES`` cycles after the reset,
       before the block can issue a read, and the block drops those beats.
     - top ``reset_stale_reads`` (DRAM model left running across the reset,
       first new read after the sweep)
     - passes
   * - 48
     - The DRAIN expiry row skipped every entry decided after the expiry,
       inherited ones included, against the inheritance rule, so a repeat
       dump would mark persisted entries skipped.
     - high
     - Only entries that are not inherited are skipped for the budget. The
       design already kept inherited codes, so only the text changed.
     - top ``budget_repeat_drain`` (G loses eight data pages, and DRAM reads
       and flash commands are held until the walk of G + 1 stops inside
       its own entries past the expiry. 6 of its 32 own entries are
       skipped and the 32 inherited entries walked after them keep their
       codes. In a second chain the budget runs out in G + 1 after its
       inherited entries, with 26 of 50 own entries dumped)
     - passes
   * - 49
     - An entry decided in the expiry cycle of a DRAIN that could end in
       that cycle had two outcomes, one of them circular.
     - medium
     - The budget skips entries from cycle B + 1, when DRAIN is known not
       to have ended in cycle B, and the energy rule says the same.
     - top ``budget_edges`` (DRAIN two and one cycles short),
       ``budget_drain``, ``large_budget_drain``
     - passes
   * - 50
     - A DRAIN expiry after an energy cut could read as a second class cut.
     - medium
     - The expiry adds a class cut only when the dump was not cut before,
       as the design did.
     - top ``budget_drain``, ``energy``
     - passes
   * - 51
     - The cycle of a budget's ``JOURNAL_TRUNC`` and whether a bitmap page
       could go out in the expiry cycle were open, so its argument and the
       log order were not fixed. A JOURNAL budget of a cycle or two expired
       before ckpt had started the journal and logged the truncation later.
     - medium
     - No journal, bitmap or tag page is issued in the expiry cycle, and
       ``JOURNAL_TRUNC`` pulses with ``JOURNAL_TIMEOUT`` in cycle B + 1, also
       when the journal has not started yet.
     - top ``budget_journal`` (both events with one stamp and the first
       bitmap page's number) and ``budget_journal_early`` (budgets of one
       and two cycles time out in cycles 2 and 3 of JOURNAL before any
       journal page, with ``JOURNAL_TRUNC`` right after the time-out, both
       with one stamp and argument 5, the first bitmap page. The seal marks
       the journal truncated, and a zero budget is refused)
     - passes
   * - 52
     - After a dump with generation 0xFFFFFFFF no ARM can succeed, the
       refusal code was unclear, and the advice to keep three generations
       free forgot that a replacing link also takes one.
     - medium
     - Generations do not wrap. ARM is then refused with ``BAD_CONFIG``,
       which names the generation check, firmware recovers by erasing
       the dump area and resetting the block, and the advice is gone.
     - top ``generation_wrap`` (ARM refused after the dump at 0xFFFFFFFF)
     - passes
   * - 53
     - A phase aborted by a power return before its budget ran out would
       still time out on a literal reading, and an abort in the expiry cycle
       had two logged modes.
     - low
     - An abort before cycle B logs no time-out, and one in cycle B logs it
       with the mode the abort returns to, as the design did.
     - top ``budget_return`` (returns one cycle apart around the SHED
       expiry)
     - passes

Resume across all dies
----------------------

The walk of every die at once replaced the one-read-at-a-time scan of rows
36 to 43 and 54 to 60. Those rows keep their cases, and their tests check the
rules that took their place. Rows 61 to 65 come from the plan of the change
and rows 66 to 74 from a review of the rewritten specification.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 61
     - Dies 0 and 2 of channel 3 go idle in one cycle, the channel takes one
       of their two reads and a fault is qualified. No read is in flight and
       the decoders are empty, so the stop ends, and the next RESUME's first
       read of channel 3 takes the other read's 20 beats as its own.
     - high
     - From the cycle after the fault pulse fq shows no new command and
       drops every read it holds and has not shown. The stop ends only when
       fq holds no read, none is offered, every commanded read has returned
       its last beat and status and the decoders and checkers are empty.
     - top ``large_stop_at_take`` (the fault swept over the cycles around a
       channel taking one of two ready reads, then RESUME at once)
     - passes
   * - 62
     - Firmware lists its blocks die by die. Taking entries in list order
       keeps one die busy at a time, and finding a die's next entry by
       searching the list is a loop over a RAM.
     - high
     - One sweep at RESUME start links each die's entries, and an ended
       entry hands its die the next one.
     - top ``large_walk_order`` and ``measure-resume-order`` (scan list die
       by die and shuffled). The full-size dump at 8,000 cycles took
       5,054,084 cycles die by die and 5,056,273 shuffled, each as the model
       predicts
     - passes
   * - 63
     - Two passing copies of sequence number s at (9, 4) and (30, 1) give
       their verdicts in either order, or in consecutive cycles where both
       would read an empty page table entry.
     - medium
     - The page table keeps the scan position of its copy, and every update
       goes through one read-modify-write path, one verdict at a time, that
       keeps the lower position.
     - top ``large_copy_orders`` (both orders, the manifest holding the
       lower copy every time) and ``large_copy_adjacent`` (last beats of the
       two copies one cycle apart, each copy first once, at channel 0 read
       times of 619 and 620 cycles). Verdicts in the same cycle are not
       reached, because each cycle of read time moves the offset by about
       two (README, known issues)
     - passes
   * - 64
     - At a read time of 40 cycles, with every slot held and both decoders
       busy, a trailer verdict makes a page wanted with no place to keep it.
     - medium
     - Each die has one fetch slot and one read outstanding, so a wanted page
       is always the die's next read, and the die reads no further trailer
       until that page's verdict.
     - top ``large_slots_throttled`` (read time 40, read beats held back so
       every die waits with a wanted page)
     - passes
   * - 65
     - G's walk ends with page 17 missing while reads of G still wait for
       verdicts. G - 1's seal check reloads the CRC list under them, or its
       pass 2 clears the page table under a late write of G.
     - medium
     - The fall-back starts only when G's walk has ended and no read of G
       waits for its verdict.
     - top ``large_fallback_inflight``
     - passes
   * - 66
     - A seal of G fails to program in blocks A, B and C, leaving decodable
       trailers, and lands in E. With A listed twice the four lowest
       positions are all failed copies, E is dropped and resume falls back.
     - medium
     - The four copies are four different pages. A copy with the address of
       one already kept only moves it to the lower of the two positions.
     - top ``large_listed_twice``
     - passes
   * - 67
     - A trailer bound to decoder 0, which is in a page's chunk 5, waits 254
       cycles while decoder 1 has nothing bound, and the two-cycle rule at
       the ports could not be observed.
     - medium
     - A decoder with no read bound is preferred. The port rule gives the
       wait from the first beat at the channel head to its taking, 394
       cycles while fewer than ``DECODERS`` reads of its kind are streaming.
     - the binding monitor of every top-level test
     - passes
   * - 68
     - The rule that reads of different dies overlap held for a
       one-at-a-time scan too, and its read time had no number.
     - medium
     - With every R at least 8 × ``CHANNELS`` + 16, some cycle of pass 1 has
       a read open on every die that holds a walked entry.
     - top ``large_walk_parallel``, ``small_walk_parallel``
     - passes
   * - 69
     - A page read waiting in fq for a status at the fault is still
       commanded and streamed, adding a read time and a page to the stop.
     - medium
     - fq drops every read not shown at the fault. Only the reads already in
       a channel's command slot and the one shown still follow the fault
       pulse, at most ``CHANNELS`` + 1, where up to 64 reads could before.
     - top ``large_resume_stop``, ``large_stop_at_take``
     - passes
   * - 70
     - A stop in pass 1 leaves ``RESUME_NEWEST`` at whatever generation the
       verdicts so far showed, which depends on timing, and firmware could
       ARM with a generation below one on flash.
     - medium
     - ``RESUME_NEWEST`` is written when pass 1 ends, and a RESUME stopped
       before that leaves the previous value. The counters and manifest of
       a stopped scan are stated as not defined.
     - top ``resume_stop``, ``large_resume_stop``
     - passes
   * - 71
     - After a stop with power not qualified good, RESUME is accepted, and
       no fault can stop that scan because none is qualified until power
       returns.
     - low
     - None in this change. The command rules are those of the release and
       the case is the same with the one-read-at-a-time scan. It is listed
       among the known issues.
     - none
     - open
   * - 72
     - In a chain of three links, pass 1 counts the pages of the oldest link
       as stale, although the manifest uses them.
     - low
     - None. The stale counter belongs to pass 1, which does not know the
       links, and the specification defines it against G and G - 1.
     - top ``full_chain`` (counters as the model gives them)
     - passes
   * - 73
     - The Bounds example gave the decoder time of the pages as that of all
       reads.
     - low
     - The figure is named as the pages' share.
     - none (text)
     - fixed
   * - 74
     - Several points were open: the end of pass 1 with no seal check, when
       fq frees a die's place, when a decoder can take the next read, one
       circular pointer or two, and whether discarded beats pass the
       decoders.
     - low
     - Each is stated: pass 1 then ends at ``RESUME_DONE``, a place frees
       when its command is taken, a decoder takes the next read of a kind
       from the cycle after the last beat, there is one pointer per kind,
       and discarded beats pass the decoders.
     - the bound checks of ``large_walk_bound`` and the rewritten pass 2
       tests
     - passes

Read retry
----------

Rows 75 to 79 come from the plan of read retry and rows 80 to 85 from a
review of its specification. Their tests are those that the feature adds.
``measure-resume-drift`` and ``power-cut`` run outside ``make test``, and
their rows give the runs in ``doc/results.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 75
     - With a retry count of 3, page 0 of entry E decodes only at offset 1
       and page 1 only at the default. Page 1 starts at offset 1, tries
       offset 2 and the table ends without the default, so page 1 is lost
       and resume falls back. A full read that starts at whatever level the
       entry holds at its command also makes the counters depend on timing.
     - high
     - Every read tries each level once: its start level, the default, then
       the table in order without the start. An entry's level is written
       only by its own trailer verdicts in page order, and a full read starts
       at the level of its own trailer.
     - top ``retry_levels`` (that entry), and ``retry_read_times`` (one
       drifted dump at two read times, equal results and counters)
     - passes
   * - 76
     - A drifted block remembers offset 3, and its first erased page read at
       offset 3 shows more than 16 zeros, so it goes through the table and
       the block never ends. Every remaining page of the block costs K + 1
       reads and the full-size target is missed.
     - high
     - Erased is judged only at the default level. A trailer that fails at
       a shifted start is read next at the default, where an erased page
       ends the entry with no further attempt and no event.
     - top ``retry_disturbed_erased`` (a drifted block whose first erased
       page is program-disturbed)
     - passes
   * - 77
     - A failed program in block B1 decodes at offset 2 with the seal's CRC
       and precedes its good retarget in B2, so the manifest gives B1, which
       firmware reads back at the default and cannot decode.
     - medium
     - A copy that decodes at the default level is preferred, then the
       lowest scan position. Every seal copy is tried once at its start
       level before any is retried, and a seal copy that passes at a shifted
       level is kept while the check looks on for one at the default. Each
       manifest entry carries its level.
     - top ``retry_failed_program`` (a data page and the seal, each beside
       its retarget)
     - passes
   * - 78
     - A flash model with a running random stream decodes a page at the
       edge of its window in pass 1 and not in pass 2, so one flash gives
       different counters and the expected values could only come from the
       design.
     - medium
     - The testbench's bit errors are a pure function of address, codeword,
       offset and seed, and the reference model computes every window.
     - top ``retry_read_times``
     - passes
   * - 79
     - With retry off, a torn trailer in a power-cut trial logs a new event.
       At a retry count of 8 about 64 exhausted reads fill the 64-entry log
       and push ``RESUME_DONE`` out.
     - low
     - The retry count resets to 0, and with it no read is repeated and no
       new event is logged. The event is limited as in row 82.
     - ``power-cut`` (retry off, 2,000 trials), top ``retry_heavy`` (the
       log still holds ``RESUME_DONE``)
     - passes
   * - 80
     - The pages of a drifted block decode only at levels 8 and 7 in turn.
       Each page starts at its neighbour's level, fails, and goes through
       the default and the whole table, so every page takes nine attempts
       and pass 1 alone costs 2.5 million cycles on that die at a read time
       of 8,000 cycles.
     - high
     - None in the order, which stays that of the plan. The Bounds section
       names this as the expensive case. A page's window normally spans
       more than one table step, so a spread of one level from page to page
       costs no retry after a block's first page. The full-size run with a
       quarter of its blocks drifted uses windows of that width. A dump
       whose neighbouring pages have disjoint one-level windows would miss
       the target and is listed in the known issues.
     - ``measure-resume-drift``
     - passes
   * - 81
     - Copy X of page s (entry 2, page 5) is a failed program that decodes
       only at level 1. Its good retarget Y (entry 3, page 7) decodes at
       levels 0 to 2, but starts at level 2 because page 6 of entry 3 did.
       Both are shifted, so the lower position, X, is kept.
     - medium
     - None. The preference compares the levels at which the copies were
       read, and reading each shifted copy again at the default would cost
       a full read of every page of a drifted block. The case is listed in
       the known issues.
     - none
     - known issue
   * - 82
     - A cut in the middle of a dump leaves a torn page on each of 64 dies.
       With a retry count of 8 each torn trailer fails every attempt, and one
       event per scan entry fills the 64-entry log, which then drops
       ``RESUME_DONE``.
     - medium
     - ``RETRY_FAIL`` pulses at most once per RESUME, with ``RESUME_DONE``,
       for the failed read of lowest scan position.
     - top ``retry_torn_pages`` (a torn page on every die, retry on)
     - passes
   * - 83
     - A page that decodes only after a retry and then fails its payload CRC
       is counted as recovered, so the difference of the two counters is
       not the number of reads that were retried and failed.
     - low
     - The counter is defined as reads that decoded only after a retry, and
       the difference as retried reads that decoded at no attempt.
     - the counters of every retry test against the model
     - passes
   * - 84
     - The manifest gives a level index, and firmware that rewrites the
       table after RESUME can no longer read the copy back.
     - low
     - The level word also holds the offset of that level as the table
       stood for the RESUME.
     - top ``retry_levels`` (level words read back)
     - passes
   * - 85
     - Several points were open: a bound for the seal check, and whether a
       programmed page that reads as erased at the default may end its
       entry.
     - low
     - The seal check makes at most 4 × (K + 1) full attempts, each within
       Tp. A page that reads as erased at the default ends its entry.
     - none (text)
     - fixed

Journal tail, ARM and reset outputs
-----------------------------------

The first five rows below broke the RTL of the release at its ports or in
its constraints. The rest came from the review of the rules that mend them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 86
     - ``JOURNAL_SIZE`` 65,536, ``JOURNAL_START`` 5,720, ``JOURNAL_END``
       5,320. The writer has wrapped and stands 400 bytes behind the reader,
       but the rounded end lands one KiB ahead of the rounded start, so one
       journal page of 1,024 bytes is dumped and the seal reads complete.
       The same with both pointers in the last KiB of a ring of 108,544.
     - high
     - The tail is the L bytes from the start, taken whole and widened
       outward, at most the ring, so an end just behind the start gives the
       whole ring (4 and 7 pages).
     - top ``journal_tail``
     - passes
   * - 87
     - The same end just behind the start in a ring above 2 MiB. The newest
       2 MiB counted from the rounded start leave out the KiB that holds the
       newest records.
     - high
     - The kept 2 MiB end at the tail's widened end, the end rounded up.
     - top ``journal_tail``
     - passes
   * - 88
     - ``CHAN_ENABLE`` or ``DIES`` written in the transfer just before ARM.
       fq's pool total follows the write four cycles later, one cycle after
       the sequencer decides, so ARM opens admission with 2 pages where 3 are
       needed, or refuses a valid pool.
     - medium
     - The pool says when its total has settled, and an ARM waits for that
       with ``CMD_STATUS.BUSY`` set, at most 6 cycles after the write.
     - top ``arm_after_write``, ``large_arm_after_write``
     - passes
   * - 89
     - ARVALID waits high with ARREADY low and ``i_rst_n`` falls. ARVALID,
       the flash command valids and status readies stay high in that cycle,
       and show their flops' power-up values in the first cycle of the
       power-up reset.
     - medium
     - Every valid, ready and request output, ``o_cap_load``, ``o_irq``,
       PREADY, PSLVERR and PRDATA are gated with ``i_rst_n``, and the
       assertions that guard them hold in the reset cycle itself.
     - top ``reset_outputs`` and the testbench's reset check in every test,
       ``netlist-xstart``
     - passes
   * - 90
     - The power-good lines had a false path, so layout could give the pin
       any route to the synchronizer, while the qualification latency has
       only one cycle to spare counted from its first flop.
     - low
     - A maximum delay of one period from the pin to that flop, with the
       clock tree left out.
     - ``make pnr UNIT=psb_pwrmon``, ``make synth``
     - passes
   * - 91
     - "Longer than 2 MiB" did not say which length. A tail of exactly
       2 MiB that starts 1 byte into a KiB widens to 2 MiB + 1 KiB.
     - medium
     - The widened length is compared, so that tail is truncated.
     - top ``journal_tail``
     - passes
   * - 92
     - Equal pointers with ``JOURNAL_FULL`` clear, a capped whole ring, and
       a ring of 0xFFFFFC00 whose rounded end reaches 2^32 each read two
       ways from the formula.
     - low
     - An empty tail is not widened, a capped tail starts at the start
       rounded down and ends at the end rounded up, and the sums do not wrap.
     - top ``journal_tail`` for the first two
     - passes
   * - 93
     - A ``POOL_COUNT`` write, ARM at once, and a fault qualified while the
       ARM waits for the pool total. Decided on the power state at the
       ``CMD`` write, the ARM would be accepted with power already failed.
     - high
     - The mode, the wcq sweep and the power state are taken in the cycle in
       which the ARM is decided, after the fault has been handled, which
       gives ``POWER_NOT_OK``.
     - top ``arm_fault_wait`` (the fault placed in each cycle from 4 before
       to 12 after the ``CMD`` write, behind a ``CHAN_ENABLE`` and a
       ``POOL_COUNT`` write)
     - passes
   * - 94
     - A reset while an ARM waits clears ``CMD_STATUS`` to zero, which the
       documented polling reads as armed.
     - medium
     - Firmware that resets the block while a command is busy reads
       ``STATUS.MODE``.
     - none (text)
     - fixed
   * - 95
     - ARVALID waits for ARREADY and a reset of the block alone drops it,
       which AXI4 allows only when the interconnect is reset too. A waiting
       acknowledgment is dropped the same way.
     - medium
     - The read address path must be reset with the block whenever a read
       address can be pending, and the front end must be reset with it or
       treat every tag without an acknowledgment as not admitted.
     - none (text)
     - fixed
   * - 96
     - A write whose setup cycle is the cycle before a reset. The master
       holds PSEL and PENABLE through the reset, and the text said nothing of
       a transfer whose access phase meets one.
     - medium
     - Such a transfer is served as if its setup cycle were the last reset
       cycle: one wait state, then a normal completion on the state after
       the reset.
     - top ``apb_reset_cross`` (writes and a read, resets of 1 and 3 cycles)
     - passes
   * - 97
     - The seal records neither the journal pointers nor the ring offset of
       the tail's first byte. A whole ring taken from a start in the middle
       of a KiB holds the newest bytes ahead of the oldest in its first KiB,
       and a truncated tail starts in the middle of a record.
     - medium
     - None in the seal format, which is that of the release. Firmware must
       find the order and the boundaries of the records from its own record
       format.
     - none
     - open

Host protocol errors
--------------------

Both rows below are cases where the text of the host interface asked for
more events than ``psb_fence`` gives. The RTL stays as it is, and the text
now says what it does.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 8

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 98
     - With tag a in flight and tags b and c free, a duplicate admission of
       a, an abandon of b and a completion of c are taken two at a time in
       one cycle. The text logged each error, and the fence gives one
       ``HOST_PROTOCOL`` pulse for each pair.
     - low
     - Errors that pulse in one cycle give one event, and the tag errors of
       one cycle always pulse together. A protocol error carries no
       argument, so a second event would tell firmware nothing more.
     - top ``fence_cases`` (each of the three pairs in one cycle)
     - passes
   * - 99
     - A completion of an in-flight tag naming a listed entry, accepted in
       SHED after the fence closed. The text logged an error for an entry
       that is not free, and the fence never sends such a completion to wcq,
       so the entry is not looked up.
     - low
     - A completion accepted while admission is closed logs an error only
       when its tag was not in flight.
     - top ``fence_cases`` (a listed entry named in SHED in five
       fault-and-return loops)
     - passes
