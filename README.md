# Pasubio-PLP

Pasubio-PLP is the power-loss protection subsystem of an enterprise NVMe SSD
controller. When a power fault is qualified it fences host writes, dumps every
acknowledged write-cache entry through BCH encoder lanes to SLC flash across
the channels, and seals a generation-numbered checkpoint. At the next power-up
it scans the dump, picks the newest complete generation and hands firmware a
manifest.

```
   PMIC ──► psb_pwrmon ──fault/energy──► psb_seq ◄──── psb_regs ◄── APB4, irq
                                          │  ▲ │
   host ──► psb_fence ──insert──► psb_wcq ◄┘  │ └──records──► psb_ckpt ──seal──┐
   front end ◄── ack ◄───┘        (lists)      │                 │  ▲          │
                                               │            page jobs │ done   │
   power manager ◄── shed ────────────────────┘                 ▼  │          │
                                                               psb_fq ◄── read requests ── psb_resume
   DRAM ◄── AXI4 read ── psb_rdma ◄── read jobs ───────────────┘  │ ▲                         ▲
                           │ payload (+ seal stream from ckpt)      │ │ channel streams         │
                           ▼                                        ▼ │                         │
                     psb_bchenc × LANES ── encoded pages ──► flash channels ──► psb_bchdec × DECODERS
```

## Features

| Feature | Where |
|---|---|
| Two-flop synchronized power-good lines, fault and debounce windows qualified on W+1 samples, power returns (bounce) | `psb_pwrmon` |
| Median-of-five and IIR voltage filter, fixed-point energy estimate above dropout, stale detection | `psb_pwrmon` |
| Phase sequencer FENCE, SHED, QUIESCE, DRAIN, JOURNAL, SEAL with per-phase budgets and commit-once | `psb_seq` |
| Energy rule per entry with a budget loaded once and in-flight energy tracking | `psb_seq_energy` |
| Admission fence within 3 cycles of the qualified fault, 1,024-tag tracker | `psb_fence` |
| Per-class age-ordered doubly linked lists, acknowledgment stamps, drain walker | `psb_wcq` |
| AXI4 read engine with 8 KiB per lane, reserved 1 KiB bursts, journal ring and bitmap addressing, poison | `psb_rdma` |
| CRC-32C and 64-bit parallel BCH encoder (GF(2^14), t = 16), 2,132-beat pages back to back | `psb_bchenc` |
| Round-robin striping over channels and dies, in-flight table, retargets, reserve blocks, resume reads | `psb_fq` |
| Data, journal, bitmap and seal pages, 3-bit entry status, seal built only when nothing is outstanding | `psb_ckpt` |
| Odd syndromes by Horner's rule (even ones squared), inversionless Berlekamp-Massey failing when deg Λ differs from the register length, 32-parallel Chien search skipped for a zero locator and failing when its root count differs from deg Λ, three chunk buffers | `psb_bchdec` |
| Two-pass resume scan with seal copies, fallback and manifest, pass 2 page reads on both decoders at once with trailer reads between their codewords | `psb_resume`, `psb_fq_read` |
| Repeat dumps after an incomplete dump: inherited entries, numbering after the previous data pages, up to four links in the seal, room and link limits | `psb_seq_chain`, `psb_ckpt_chain` |
| Tag pages with the host tag and stamp of every skipped and poisoned entry, written before the seal and counted in the space and energy reserves | `psb_ckpt_job`, `psb_rdma`, `psb_wcq` |
| Resume through the chain's links, fall-back by one generation, newest generation seen in `RESUME_NEWEST` | `psb_resume` |
| APB4 registers with range checks, pool and scan windows, events and interrupts | `psb_regs` |
| Capacitor health test: load pulse on `o_cap_load`, readings from the median filter, restoring divider, discard and alarm rules | `psb_pwrmon_health` |
| Event log of 64 entries with mode, timestamp and argument, counted drops, an interrupt from every listed event | `psb_regs_log` |

The specification is `doc/interface.rst` with `doc/registers.rst`. The
review cases and their tests are in `doc/design_review.rst`. The firmware
header is `sw/psb_regs.h`.

## Builds

| Parameter | Large (`psb_top_large`) | Small (`psb_top_small`) |
|---|---|---|
| Channels | 16 | 8 |
| Cache entries | 8,192 | 2,048 |
| DRAM port | 256 bits | 128 bits |
| Encoder lanes | 2 | 1 |
| Decoders | 2 | 1 |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3 with
galois 0.4.12 and, for `make model`, rumur. `.ci/run` checks for them and
installs galois.

```
make lint      # Verilator -Wall and slang on both builds
make elab      # Yosys elaboration checks on both builds
make test      # unit and top-level tests
make model     # Murphi models (outside CI)
make coverage  # line and branch coverage of the RTL over the top-level tests
make formal    # SymbiYosys proofs at small sizes
make mutants   # every mutation row, each selected in turn in one mutant copy of the RTL
make mutant-m34-proof  # equivalence proof of mutation row m34 (outside CI)
make synth     # ASAP7 synthesis and slow-corner timing of the large build (outside CI)
make netlist-test    # large_dump on the synthesized netlist in Verilator (outside CI)
make netlist-xstart  # reset of the synthesized netlist from an all-X start in Icarus (outside CI)
make pnr       # ASAP7 layout of the large build, block by block (outside CI)
```

CI (`.ci/run`) runs the targets `lint`, `elab`, `test`, `coverage`,
`formal` and `mutants` in that order, as five stages (`lint` and `elab`
share one), the last with the mutation rows of every unit
(`doc/mutants.rst`). It takes its job count from `nproc`
(`CI_JOBS` overrides it), prints the wall time and the CPU time of each
stage, and stops at the first stage that fails.
The full-size dump (`measure-dump`) and its resume (`measure-resume`), the
power-cut trials (`power-cut`),
`make model`, `make synth`, `make pnr` and the gate-level runs run outside
it because of their run time.

The two top-level testbenches are built once, with coverage
instrumentation, and every top-level test of `make test` leaves its coverage
data under `build/cov/data`. `make coverage` only merges and summarizes that
data, so it must follow `make test`, and it fails when a test's data is
missing (`doc/coverage.rst`). `make test` prints the run time of each
top-level test. The mutant copies of the RTL are built without coverage
(`TOP_COVERAGE=0`).

Every top-level test runs on a fixed seed, which the simulator gets as
`+verilator+seed+N`. The host, APB, DRAM and PMIC models, each flash
channel and the test process draw from random streams of their own
(`tb_random` in `dv/top/psb_tb_pkg.sv`), seeded from that number and the
stream's name. The stimulus of a seed therefore does not depend on the
order in which the simulator runs the models at a clock edge, which differs
between the RTL and netlist builds, nor on the random start values of
`+verilator+rand+reset+2`.

`make synth` takes the large build through the OpenROAD flow's synthesis on
ASAP7 from `syn/config.mk` and `syn/constraint.sdc`, with the flow's outputs
under `$(BUILD)/orfs`, and then times the netlist with OpenSTA at the slow
corner. In that run (define `PSB_FAKERAM`) every RAM wrapper above 4,096 bits
is built from tiles of the platform's fakeram and fakeregfile macros, and
smaller ones stay in flops. Lint, elab and simulation never see the macros.
`make synth-models` runs the tiled wrappers against behavioural models of
the macros (`syn/models`) in the wcq unit test at 8,192 entries and in
`large_dump`.

`make netlist-test` and `make netlist-xstart` simulate the netlist that
`make synth` writes, and run the synthesis first when it is missing or older
than the RTL. `NETLIST=<file>` points them at another netlist of
`psb_top_large`. Both read the platform's ASAP7 cell models and the macro
models of `syn/models`.

`netlist-test` builds `tb_psb_top` with `-DPSB_LARGE -DPSB_NETLIST` in
Verilator and runs `large_dump` against the reference model. The netlist
keeps `u_top.pwr_fault`, which the fence check and the host model read, but
it has no net for the mode, `HEALTH_BUSY` or the resume fetch slots. With
`PSB_NETLIST` the testbench leaves out those probes, the three health
assertions on them and the pass 2 watch of the resume tests, and refuses
every test that reads them, so only `large_dump` runs. The RTL build reads
the same signals as before. Verilator gets a two-state model of the one flop
cell in the netlist (`dv/gate/asap7_dffhqx4.v`), because the platform's UDP
model of it triples the generated C++.

Verilator's inlining takes time that grows with the square of the instance
count of each module, and the netlist holds 55,275 instances of its most
common cell (`XNOR2x2_ASAP7_75t_R`). A build of the netlist as written was
still in Verilator's front end after 59 minutes. `scripts/gate_cells.py`
therefore writes a copy of the netlist under `$(BUILD)/gate/cells` in which
every module instantiates cells of its own (`XNOR2x2_ASAP7_75t_R_m7` in
module 7), with one copy of the two-state cell models for each, and the
build reads that copy. Only the cell names change. `dv/gate/netlist.vlt`
keeps the units out of Verilator's inlining, and `GATE_JOBS` (default 3)
sets the C++ compile jobs.

`netlist-xstart` runs `dv/gate/tb_psb_xstart.sv` in Icarus. Every flop (the
platform's UDP model) and every macro output starts at X, and nothing is
forced or initialized. The specification sets no minimum reset length, so
`i_rst_n` is held low over a single rising edge. For the next 500 cycles,
with power good and every other input idle, the bench checks at each
falling edge that these outputs are known and at the levels of the
specification's clock and reset section:

| Output | Level |
|---|---|
| every valid, `o_shed_req`, `o_quiesce_req`, `o_cap_load`, `o_irq` | low |
| `o_adm_ready`, `o_cmp_ready`, `o_abn_ready`, `o_fl_ready` | low, the entry sweep is still running |
| `o_axi_rready` | high |
| `o_pready`, `o_pslverr`, `o_prdata` | low, no transfer |
| `o_fc_sts_ready`, `o_fr_tready` | known, the specification leaves the level open |

A failure names the output and the first cycles in which it was wrong.

## Measured results

Every figure below was printed by the make target named in its row, on the
fixed seeds that target uses.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Fault qualification latency | programmed window W plus at most 4 cycles | W + 2 after the first synchronizer flop, W = 1, 2, 5, 32, 200 | `top-fence_latency` |
| Fence after the qualified fault | within 8 cycles | admission ready low from the cycle after the fault pulse | `top-fence_latency` |
| Glitch trains shorter than the window | no false trigger | 300 glitches each at W = 2, 8, 32 ignored, W + 4.5 qualified | `top-glitch` |
| Energy rule, constant estimate | exactly floor((E - R) / e) entries dumped | 31 of 100, as the model predicts | `top-energy` |
| Encoder lane page | 2,132 beats back to back | 2,132 cycles a page | `test-bchenc` |
| Decoder throughput | one chunk per 264 cycles | 264.0 cycles a chunk | `test-bchdec` |
| Decoder, GF(2^6) t = 2 | every pattern of weight 0 to 2 matches galois | 33,088 codewords, all match | `test-bchdec-gf6` |
| Decoder accuracy at p = 1.3e-3 | failures inside the 95% binomial interval [88, 127] | 113 of 2,000, no wrong data past BCH and CRC | `test-bch-accuracy` |
| wcq list operations | one every 4 cycles | one every 2.0 cycles mixed, 3.0 inserts only | `test-wcq` |
| Small dump, 40 entries (16 pages) | none | sealed 42,318 cycles after the line dropped | `top-smoke_dump` |
| Large build, 375 entries, two lanes | completes | sealed 152,181 cycles after the line dropped | `top-large_dump` |
| Large build under faults, with backpressure | dump, seal, entry status and resume match the model | 16 program failures on 10 channels, 8 in flight at once, the page before the seal retargeted twice; poisoned slots read on lane 0 (9) and lane 1 (6); energy cut at drain position 73 of 280, inside class 1 (70 entries a class); reset in DRAIN with both lanes reading, then resume falls back | `top-large_prog_fail`, `top-large_dram_errors`, `top-large_energy_cut`, `top-large_reset_dump` |
| Resume pass 2, large build | both decoders at once, so faster than one decoder (16 x 263 cycles a full read) | first scan: 60 full reads in pass 2 in 139,165 cycles against at least 252,480 for one decoder (1.81 times as long); each decoder took 30 page reads and had one open 96.8% and 97.0% of the pass, and no free decoder waited more than 5 cycles for a page on a free channel (the test fails past 64). The whole scan, 61 full reads, took 182,062 cycles, against 210,992 before both decoders took page reads on their own. In the same test's fall-back scan, whose preloaded older generation sits in two blocks of 16 and 5 pages, pass 2 ran 64 full reads in 191,374 cycles (one decoder: at least 269,312), with the decoders busy 87.4% and 60.4% | `top-large_resume` |
| Resume pass 2 over blocks of many pages, large build, channel model without idle cycles | result as the model, pass 2 within the specification's bound (219,481 cycles for 43 trailer reads and 41 full reads with a read time of 42 cycles), counted at the ports from the first pass 2 trailer command to `RESUME_DONE` | a dump of 42 pages in two blocks of 24 pages on two channels: 153,719 cycles, decoder 0 took 34 page reads and was busy 95.7% of the pass, decoder 1 took 7 and 19.7%. The same dump in one block of 48 on one die: 182,120 cycles, all 41 page reads on decoder 0 | `top-large_resume_deep_blocks` |
| Resume pass 2 rules at the ports, large build (review cases 55 to 58 and 60) | each pass 2 within its own bound, and the verdict, open read, decoder and trailer rules as the specification gives them | a pass 2 that ends in a fall-back took 64,499 cycles against its bound of 145,444 and the fall-back's pass 46,787 against 128,129. With every read status held 2,000 cycles, pass 1 commands each of 6 trailer reads on a free die before the status of the read before it, the fall-back's first seal copy is commanded while a page read waits 1,889 cycles for its status, `RESUME_DONE` pulses 3 cycles after the last status, and each of 36 page reads that follows another on its channel is commanded after that read's status. The decoder of a trailer read matches the page reads open three cycles before its command in every run, including the last cycle a read is open and the first after it closes. With channels reading in 42, 242 and 642 cycles, pass 2 took 141,224 cycles against 269,881 from the largest. A trailer read on another die of the walk's channel waits behind a page picked in a lapse in 3 cases | `top-large_fallback_bound`, `top-large_slow_status`, `top-large_resume_decoder_edges`, `top-large_resume_read_times`, `top-large_resume_lapse_die` |
| Phase budgets that run out in the middle of SHED, QUIESCE, DRAIN, JOURNAL and SEAL, small build | seal, entry status, journal, event log, interrupt and resume match the model, and every time-out pulses in cycle B + 1 of its phase | SHED and QUIESCE time out in cycles 301 and 401 of budgets of 300 and 400, with the unacknowledged domains in the argument; half the measured DRAIN (49,465 of 98,931 cycles) dumps 114 of 200 entries with a class cut at the next one; half the measured JOURNAL (13,485 of 26,970 cycles) issues 5 of 8 journal pages, then the bitmap and tag pages, the seal marks the journal truncated, and `JOURNAL_TIMEOUT` and `JOURNAL_TRUNC` carry the same timestamp and the first bitmap page's sequence number; a JOURNAL budget of 23,599 cycles runs out in the tag pages and leaves the journal complete with no `JOURNAL_TRUNC`; SEAL time-outs while waiting for pages and while the seal programs leave a complete dump | `top-budget_shed`, `top-budget_quiesce`, `top-budget_drain`, `top-budget_journal`, `top-budget_seal` |
| DRAIN budget on the large build | the same checks, both lanes reading at the expiry | 210 of 400 entries dumped with half the measured DRAIN (budget 57,848 cycles, time-out logged in cycle 57,849 of the phase), both lanes with reads outstanding at the time-out | `top-large_budget_drain` |
| Budgets at the cycle a phase ends anyway, and power returns at an expiry | outcomes the specification fixes, predicted by the model | SHED ends on its own after 42 cycles and QUIESCE's acknowledgment comes 51 cycles in. SHED budgets of 41 and more and QUIESCE budgets of 51 and more log no time-out, while 40 and 50 time out in cycles 41 and 51. DRAIN (8,633 cycles) and JOURNAL (25,623 cycles) log no time-out with a budget one cycle short, and two cycles short they time out in their last cycle with nothing skipped and the journal complete. A return in the last SHED cycle aborts to ARMED with the time-out logged in ARMED; a return in the cycle of the DRAIN expiry is only logged and 74 of 120 entries are sealed | `top-budget_edges`, `top-budget_return` |
| Budgets that run out in a repeat dump or before the first journal page, small build | outcomes the specification fixes, predicted by the model | a repeat dump whose walk is held inside its own entries past a DRAIN budget of 200,000 cycles times out in cycle 200,001, skips 6 of its 32 own entries, and the 32 inherited entries walked after the time-out keep their codes. After a budget cut of G at 4,000 cycles, G + 1 dumps 26 of its 50 own entries and times out in cycle 4,001. JOURNAL budgets of 1 and 2 cycles time out in cycles 2 and 3 before any journal page, with `JOURNAL_TRUNC` at the same stamp and the journal marked truncated in the seal | `top-budget_repeat_drain`, `top-budget_journal_early` |
| JOURNAL budgets that run out while a journal page is read from DRAM, or in the cycle a journal page would be issued | seal, journal truncation mark, event log and resume as the model predicts | small build: the budget expires with 2 reads of journal page 4 outstanding and 8 of its 16 bursts requested, and the seal holds 9 of 16 journal pages, marked truncated. Large build: pages 5 and 6 each have 3 reads outstanding and the seal holds 10 of 24. Every page in the seal was read whole and no other journal page was read. Budgets one cycle apart around the issue of journal page 10 (23,630 to 23,634) each match the model | `top-budget_journal_read`, `top-large_budget_journal_read`, `top-budget_journal_issue` |
| Repeat dumps at the top of the generation range | no generation wraps, seal and resume match the model | a chain from 0xFFFFFFFE takes one repeat dump at 0xFFFFFFFF (24 entries persisted over two links) and logs `REPEAT_REFUSED` for the next fault in SEALED and in IDLE; a first dump at 0xFFFFFFFF is sealed, its repeat dump is refused and ARM is then refused with `BAD_CONFIG` | `top-generation_wrap` |
| Health test estimate | within C / (x - 1) + 1 of the bank model's capacitance C for a droop of x codes | banks of 1,024, 700 and 2,000 read 1,024, 697 and 1,985, an aged bank of 400 reads 399 and raises the alarm | `top-health` |
| Event log overflow | the newest entries are dropped and counted | 64 entries kept in the model's order, 7 dropped | `top-log_cases` |
| Fence, lists and seal invariants and the DRAM lane turn at small sizes | proved | 5 full k-induction proofs, 1 bounded check (depth 8) and 4 cover runs pass | `formal` |
| Full-size dump: 8,192 entries and a 2 MiB journal tail, 16 channels x 4 dies at 5.12 GB/s, DRAM latency 600. Each of the 64 flash dies is busy for the 2,132-beat transfer of a page and then for 66,000 cycles, plus up to 200 of jitter, counted from the page's last beat (or from its command, if the data came first), and takes its next command once the status is accepted. The dies together take 64 pages of 17,056 bytes every 68,132 cycles or so, 16 bytes a cycle, which is 5.12 GB/s at 320 MHz | sealed within 2.6 million cycles of the qualified fault | 2,499,114 cycles, 2,189 pages (2,048 data, 128 journal, 4 bitmap, 8 tag), all matching the model | `measure-dump` (outside `make test`, 87 s run on the RTL of this README) |
| Resume of the full-size dump of `measure-dump` after a power cut past its seal, 2,189 pages, 2,255 trailer reads in each pass and 2,188 pages read in full in pass 2. Read time 40 cycles as in `measure-dump`, and 8,000 cycles (25 µs at 320 MHz, near an SLC page read) | result, manifest and counters as the model predicts, pass 2 within the specification's bound. The requirements set no resume time | at 40 cycles: pass 1 257,312 cycles, seal check 6,616, pass 2 9,280,898 (0.797 of its bound of 11,648,489, and 0.99 times one decoder's input time of 9,329,632, so pass 2 runs at the speed of one decoder), 29.8 ms from RESUME to `RESUME_DONE`. Decoder 0 took 2,083 page reads and was busy 96.9%, decoder 1 105 and 4.9%. At 8,000 cycles: pass 1 18,207,112, seal check 14,576, pass 2 43,721,930 (0.930 of its bound of 47,014,769), 193.6 ms in all, decoder 0 2,158 page reads at 60.6% busy, decoder 1 30. There the flash reads set the pace | `measure-resume-fast` (375 s on the RTL of this README), `measure-resume-slc` (rerun on the RTL of this README with the same figures, 82 minutes including the build of the coverage model, on a shared machine), both outside `make test`, seed 33 |
| Repeat-dump chain to `MAX_PAGES`, large build: the first 117 data pages of G fail every program, G + 1 runs out of sequence numbers at N = 2,303 and G + 2 starts at D = 2,164 with no data page, so D + J + B + T + 1 = 2,304 | page table and manifest full, resume as the model predicts, and the next repeat dump refused by the room rule | G, G + 1 and G + 2 sealed 2,865,121, 311,347 and 189,170 cycles after their line drops, with three links. After one more journal page written in IDLE, the next fault logs `REPEAT_REFUSED` once and programs nothing, and the `DUMP_` registers keep G + 2. Resume returns generation 302 with 2,304 pages in 9.6 million cycles, matches the model's status, counters and all 2,306 manifest words read, and reads all 8,188 persisted entries back through the manifest | `top-full_chain` |
| Power-cut trials: dumps of up to seven pages over a preloaded generation before, program failures in two trials of five, energy cuts and poisoned entries, and in one trial of three a repeat dump started from SEALED or IDLE after a first dump left incomplete by an energy cut, a seal that failed four times or a data or tag page that was never placed, cut at a random cycle from the line drop to past the seal. Every page programmed before the cut is compared with the model, in trials with program failures too | resume agrees with the model at 1,990 of 2,000 points | 2,000 of 2,000 agreed (931 s in two simulator runs of 1,000 trials on seeds 40 and 41, `POWER_CUT_JOBS=2` on two cores, on the current RTL and testbench with the coverage build of `make test`). Of the trials, 667 were repeat dumps (332 from SEALED, 335 from IDLE), whose first dump was left incomplete by a failed seal in 220 and a page not placed in 207, and otherwise by an energy cut. The setups counted 291 energy cuts and 457 poisoned entries. Program failures hit data, journal, bitmap, tag and seal pages in 103, 81, 81, 175 and 372 trials, and in 1 of them a page was not placed before a seal that reached flash. A cut can fall in more than one place, for example in one page's transfer while another page programs. In ordinary dumps the cuts fell in data, journal, bitmap, tag and seal page transfers (220, 104, 92, 398, 207), in programs of those pages (50, 16, 16, 83, 41), with a retarget pending (123), between seal copies (49), between pages (4), before the first page (19), after the seal (192) and after a seal that failed (15). In repeat dumps they fell in the repeat dump's data, journal, bitmap, tag and seal page transfers (49, 45, 52, 213, 129), in programs (10, 12, 14, 33, 34), with a retarget pending (56), between seal copies (45), before the first page (16), after the seal (106) and after a seal that failed (4). The runs split the trials differently from earlier runs, and the models now draw from streams of their own, so the trials differ from theirs. `top-power_cut_short` agrees at 50 of 50 |
| ASAP7 synthesis of the whole large build | fits the flow, memories in macros | 391,284 cells, 119 of them macros, 150,125 µm² of which 95,689 µm² in macros, 16.5 minutes with `SYNTH_CORES=2` beside two layout runs. An earlier run on the RTL before the `psb_ckpt` output change took 9.5 minutes on an idle machine, with Yosys on one core and at most 1.3 GB | `make synth` (outside CI) |
| Worst setup slack at the slow corner (WC, 0.63 V, 100 C), 320 MHz, before placement | not negative | +358.2 ps, from `i_pwrite` to `u_regs.u_log` `dropped_r[10]`, which is also the worst input path | `make synth` (outside CI) |
| Worst register-to-register and output paths, same run | not negative | +1,051.6 ps from `u_fq.u_place` `table_waddr[0]` to `u_fq.u_place.u_die` `o_free_pages[10]`, +1,012.1 ps from a `u_fq.u_route` flop to `o_fw_tdata[782]` | `make synth` (outside CI) |
| Worst paths through the resume page reads, the repeat-dump chains and the tag stream, same run | not negative | `u_resume.u_fetch`: +1,670.7 ps from `g_lane[1].u_check` `o_res_valid` through the verdict check to the write data of the `u_resume.u_table` manifest macro. `u_ckpt.u_chain`: +1,865.7 ps. `u_seq.u_chain`: +2,475.0 ps. Tag stream in `u_rdma`: +1,949.0 ps from `tag_half_r` to the `g_lane[1].u_bchenc` remainder | `make synth` (outside CI) |
| Netlist of `make synth` in Verilator, `large_dump` with `-DPSB_NETLIST` | passes against the reference model | passes on the netlist of an earlier `make synth` run (395,881 cells, before the channel fix in `psb_resume_fetch` and the `psb_ckpt` output change), and was not run on the netlist above: 375 entries sealed 152,181 cycles after the line dropped in cycle 9,603, with the dump and the entry status as the model predicts. That is the same line drop and seal cycle as the RTL in `top-large_dump`. Build 1,260 s, of which Verilator took 405 s and 7.5 GB (653 C++ files) and the C++ compile with three jobs the rest, run 38 s | `netlist-test` (outside CI) |
| Netlist of `make synth` in Icarus, every flop and macro output starting at X, nothing forced, `i_rst_n` low over one rising edge, then 500 cycles with the ports idle | every control output known and at its reset level from the first cycle after reset | all 18 checked outputs known and at level in all 500 cycles, 8 of them unknown before the reset edge, on the netlist of the `make synth` run above. Compile 40 s, run 58 s, beside two layout runs. An earlier build of this bench, run by hand with `+reset_cycles=0`, failed with 16 outputs unknown in every cycle, so the check does see a netlist that is not reset | `netlist-xstart` (outside CI) |
| Line and branch coverage of the `rtl/` files over the top-level tests of `make test`, both builds merged, exclusions with reasons in `dv/cov/exclusions.txt` (`doc/coverage.rst`) | at least 90% of lines and 90% of branches | lines 99.3% (4,005 of 4,033), branches 98.3% (1,331 of 1,354), all 13 SVA cover properties hit, 77 runs of the 75 test targets that must pass, in the two-core clean-clone `.ci/run` below | `make coverage` |
| Mutation check, 30 one-line faults drawn across the units (`dv/mutants/mutants.tsv`) | every row killed, shown equivalent or waived (at most two) | 26 killed, m03 equivalent (eqy), m34 equivalent (SymbiYosys miter, `make mutant-m34-proof`, whose four proofs pass on the RTL of this README), m28 and m33 waived, none survived, in the two-core clean-clone `.ci/run` below | `mutants`, `mutant-m34-proof` (outside CI) |
| CI time, `.ci/run` from a clean clone with an empty HOME | within 90 minutes on two cores and 30 minutes on eight | two cores (`taskset -c 0,1`, two jobs), on the RTL and testbench of this README, with two layout runs on the remaining six cores: 67 min 57 s, lint and elab 43 s, test 2,787 s, coverage 3 s, formal 151 s, mutants 1,091 s, 7,739 CPU seconds. Eight cores were not measured on this RTL and testbench | `.ci/run` |

The `measure-dump` figure comes from one run of that target (seed 33), not
from a CI run.
The `make synth` figures come from a run on the RTL of this README. The
`netlist-test` figures come from the netlist of an earlier synthesis
(395,881 cells), on the RTL before the channel fix in `psb_resume_fetch`,
and were not repeated on the new netlist.
The `make synth` slacks come from an ideal clock and no wire load, and leave
out the paths from `i_rst_n`, whose net has no buffer tree before placement.
The fakeram timing models have one corner, which the slow corner uses as it
is.

## Layout

`make pnr` lays out the large build on ASAP7 block by block with the stock
OpenROAD flow, from the same `syn/config.mk` and `syn/constraint.sdc` as
`make synth`, and then checks every block with `syn/pnr_check.py`. It fails
unless every block is routed with no DRC violation and no negative setup or
hold slack at the slow (WC) and fast (BC) corners at 320 MHz.
`make pnr UNIT=psb_fq_die` lays out one block, and `make pnr-check` runs the
check alone. The flow works in `$(BUILD)/pnr`. Each block of
`syn/blocks.mk` is synthesized alone at its large-build parameters and keeps
the fakeram macros of `make synth`. One run holds about 60,000 cells in
24 GB, so the decoder and the flash queue are laid out as their large
submodules first and then as the rest of the unit with those submodules as
macros. A block placed as a macro gets the platform's power grid for a block
and routes below M6, and its parent takes the grid of `syn/pdn_blocks.tcl`
over it. One decoder and one encoder lane are laid out.

The ports of a block face other units, so the SDC times them against a
virtual clock (`unit_clock`) whose early and late source latencies stand for
the balanced clock tree at the top. Each end of a path between units gets
40% of the cycle, with a minimum of 30 ps at the inputs and -30 ps at the
outputs. The reset is timed on the same clock with 30% of the cycle and at
least 30 ps, because the SoC's reset synchronizer is a flop behind that
tree, and the power-good lines are not timed. The latencies are the earliest
BC and the latest WC insertion delay of the block's tree measured in an
earlier run, from `PNR_LATENCY_<module>` in `syn/blocks.mk`. The outputs are
captured on a copy of that clock whose late latency can be the latest fast
corner figure, because output hold matters at the fast corner. A block
without figures uses 60 and 123 ps, those of the routed `psb_bchdec_syn`,
until its first run has measured its tree. Hold repair aims 20 ps above
zero, and 40 ps in `psb_fq_die` and `psb_bchdec_chien`.

Every block of the table with figures was laid out with the current SDC,
and the blocks that `psb_bchdec` and `psb_fq` place as macros were laid out
as macro blocks. The "Own latency" column is the re-timing at the block's own
tree, corner by corner, that `syn/pnr_report.tcl` does after the run. Slacks
are in picoseconds. The method in full and the history of each block are in
`doc/layout.rst`.

| Block (`make pnr UNIT=...`) | Parameters | Cells, `make synth` | Cells, layout | Macros | Core area (µm²) | Utilization | WC setup | WC hold | BC setup | BC hold | Own latency | Unrouted nets | DRC | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `psb_bchdec_syn` | M = 14, T = 16, P = 32 | 5,566 | 5,392 | 0 | 2,637 | 34% | +208.7 | +56.3 | +407.4 | +1.9 | +51.8 | 0 | 0 | pass |
| `psb_bchenc` | M = 14, T = 16 | 9,481 | 9,072 | 0 | 3,411 | 45% | +866.2 | +32.2 | +1,357.4 | +5.6 | +35.9 | 0 | 0 | pass |
| `psb_bchdec_chien` | M = 14, T = 16, P = 32 | 38,416 | 33,302 | 0 | 20,101 | 27% | +796.4 | +78.6 | +1,226.7 | +10.4 | +4.7 | 0 | 0 | pass |
| `psb_bchdec_bm` | M = 14, T = 16 | 26,595 | 26,665 | 0 | 11,670 | 31% | +1,082.8 | +94.4 | +1,412.2 | +20.7 | +17.2 | 0 | 0 | pass |
| `psb_bchdec` | M = 14, T = 16, P = 32 | 386 and its own logic |  | 3, and the three blocks above | | | | | | | | | | first run stopped in the detailed router after 4 hours at 685 violations (355 at best), nearly all of them next to the chunk buffers, with hold at the inputs of the macro blocks down to -53.8 ps after global routing. Second run, with halos of 6 µm, stopped in clock tree synthesis when hold repair reached its buffer limit at -268.8 ps |
| `psb_fq_done` | CHANNELS = 16, LANES = 2 | 22,925 | 21,629 | 0 | 9,213 | 32% | +181.3 | +78.5 | +383.8 | +16.5 | +24.3 | 0 | 0 | pass |
| `psb_fq_die` | CHANNELS = 16, DIES = 4 | 14,529 | 14,831 | 0 | 6,357 | 37% | +213.2 | +62.8 | +1,018.5 | +12.0 | +32.1 | 0 | 0 | pass |
| `psb_fq` | CHANNELS = 16, DIES = 4, LANES = 2, DECODERS = 2, MAX_PAGES = 2304, ENTRIES = 8192 | 24,242, and 20,834 in `psb_fq_place` | 44,767 | 14, and the two blocks above | | | | | | | | | | stopped in clock tree synthesis: its tree spreads 369 to 635 ps at BC and 533 to 834 ps at WC, and hold repair reached its buffer limit |
| `psb_resume` | CHANNELS = 16, DIES = 4, DECODERS = 2, MAX_PAGES = 2304 | 37,773 | 35,580 | 15 | 29,972 | 42% | +84.8 | +79.3 | +492.5 | +32.4 | +7.4 | 0 | 0 | pass |
| `psb_ckpt` | ENTRIES = 8192, MAX_PAGES = 2304 | 41,139 | 40,764 | 26 | 31,573 | 42% | +64.3 | +82.8 | +237.5 | -9.0 | +4.6 | 0 | 0 | second run, at its own figures from the first: routes clean and misses only BC hold, by 9.0 ps, and passes at its own routed tree |
| `psb_regs` | CHANNELS = 16, DIES = 4, ENTRIES = 8192, LANES = 2, DECODERS = 2 | 20,393 | 17,662 | 2 | 7,479 | 43% | +434.3 | +51.6 | +622.3 | +7.0 | +7.0 | 0 | 0 | pass |
| `psb_rdma` | LANES = 2, AXI_DATA_W = 256, ENTRIES = 8192 | 20,525 | 21,157 | 20 | 21,061 | 43% | +243.7 | +66.1 | +517.5 | -20.2 | +22.2 | 0 | 0 | failed BC hold by 20.2 ps at `o_axi_arvalid` against the unit clock figures of its first run, passes at its own routed tree |
| `psb_fence` | none | 12,699 | 12,689 | 0 | 4,105 | 42% | +545.2 | +50.1 | +726.1 | +8.0 | +23.8 | 0 | 0 | pass |
| `psb_pwrmon` | none | 8,883 | 8,793 | 0 | 2,809 | 42% | +537.8 | +41.5 | +780.2 | +3.8 | +40.4 | 0 | 0 | pass |
| `psb_seq` | ENTRIES = 8192 | 6,332 | 6,024 | 0 | 1,994 | 46% | +246.1 | +34.8 | +421.8 | +1.2 | +48.4 | 0 | 0 | pass |
| `psb_wcq` | ENTRIES = 8192 | 4,581 | 4,938 | 36 | 178,138 | 40% | | | | | | | | detailed router ran out of memory at 40%, and at 55% detailed placement failed in global routing, see `doc/layout.rst` |

## Known issues

| Item | Reason |
|---|---|
| Mutants m28 and m33 waived without a proof | m28 changes a ckpt branch that the sequencer never reaches from the top level (an argument, not a proof), and m33 reads one bit past a vector, which Verilator reads as 0. Both waivers are used |
| Layout of `psb_fq` | four runs, none routed. The last two got through the floorplan and placement, but the clock tree has to reach macros on every side of a die 256 µm wide and spreads over about 300 ps at each corner (369.3 to 635.4 ps at BC, 532.6 to 834.2 ps at WC), and in the fourth run, timed at those figures, hold repair in clock tree synthesis reached its buffer limit (RSZ-0060). The next attempt needs a smaller die or another arrangement of the macros (`doc/layout.rst`) |
| Layout of `psb_bchdec` | two runs, none routed. The first globally routed with no overflow, but the detailed router got down to 355 violations at best and stood at 685 when it was stopped after 4 hours, nearly all of them in one corner where the pins of the three chunk buffers faced a channel 4 µm wide. It also left hold short by 53.8 ps at an input of the syndrome block. The second, with halos of 6 µm, stopped in clock tree synthesis, where hold repair at the inputs of the macro blocks reached its buffer limit (RSZ-0060) at -268.8 ps. The parent's tree is deep (238.6 to 436.2 ps at BC, 354.4 to 501.6 ps at WC before repair) against the default unit clock of 60 and 123 ps, with the macro clock pins at the late end. `syn/blocks.mk` now gives the block those figures, and the third run is not made (`doc/layout.rst`) |
| Layout of `psb_ckpt` | its second run, on the RTL that keeps `i_drain` off every output and timed at the tree figures of its first run (133, 376 and 243 ps), routes clean and meets setup at both corners, but misses BC hold by 9.0 ps because the routed tree came out shallower at its late end than those figures (154.1 to 229.4 ps at BC). At its own routed tree every slack is positive (+4.6 ps). 94 minutes at a peak of 17.7 GB. Two attempts made |
| Layout of `psb_rdma` | routes clean at the clock tree figures of its first run, but misses BC hold by 20.2 ps at `o_axi_arvalid`, a flop-driven output, because the routed tree came out shallower than those figures. At its own routed tree every slack is positive (+22.2 ps). Two attempts made |
| Layout of `psb_wcq` | the detailed router ran out of memory at 40% (11.1 GB), and at 55% the hold buffers could not be placed between the RAM macros. Not run again, because it needs about 14 GB with nothing else heavy on the machine |
| Resume pass 2 on blocks that hold many pages | the pages of one scan list entry sit on one die, which reads one page at a time, and with no buffer in front of a decoder the channel moves a page only as fast as that decoder takes it, so pass 2 over such a dump runs at about the speed of one decoder. The walk reaches pages of other dies only as the eight fetch slots are freed (case 37 of `doc/design_review.rst`). `top-large_resume_deep_blocks` checks the result and the specification's bound on pass 2 over two blocks of 24 pages and over one block of 48. At full size (`measure-resume-fast`, 2,188 pages read in full, 40 cycles of read time) pass 2 takes 9,280,898 cycles (29.0 ms), 0.99 times the 9,329,632 cycles that one decoder needs for its input alone, with decoder 0 taking 2,083 of the page reads. The whole resume takes 29.8 ms there and 193.6 ms at a read time of 25 µs |
| What the coverage figures leave out | Verilator puts line points on procedural blocks only, so a continuous `assign` enters the figures only through the branch points of a `?:` in it, and the unit testbenches are not measured. The uncovered lines and branches that are left are listed in `doc/coverage.rst` |
| `top-large_first_tie` fails (review case 30) | no setup makes both lanes ask for a read in the cycle that ARVALID first rises after reset, because fq hands the first page after a reset to lane 0 and lane 0 asks first, so the rule that lane 0 wins that tie is never exercised at the ports. The rule is proven inside `psb_rdma` instead (`formal-rdma-turn`). The specification does not say which lane takes a page |
