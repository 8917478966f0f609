# Sioule-RRU

Sioule-RRU is a rollback-recovery block for two RV32IM cores, written in SystemVerilog for IHP
SG13G2 at 96 MHz. It sits between the cores' data ports and memory. Every store waits in a
128-entry store journal, protected by a Hsiao SEC-DED code, until the epoch that wrote it is
validated, and only then drains to memory. Register writes reported on the cores' commit ports go
into a double-buffered checkpoint at no stall cost. When an error is detected, the open epoch is
discarded, the cores are restored from the checkpoint and execute again from the last validation
point.

```
 core0 AXI ──► core port 0 ─┐                          ┌──► memory port (AXI4) ──► memory
 core1 AXI ──► core port 1 ─┼─► store journal ──► drain engine ─┘        ▲
   (lockstep mirror and     │    tags in flops,                           │
    request compare)        │    data in 2 SRAM banks                     │
                            └─► load forwarding ◄── memory reads ─────────┘
 core0/1 commit ──► commit interface, lockstep checker ──► register checkpoint (2 files)
 core0/1 parity ──────────┴──► recovery sequencer ◄──────────┴──► restore ports
 APB ──► registers (configuration, status, error log, counters, injection)
```

## Features

- Two modes set through APB: lockstep (the cores run two cycles apart, commit records and core 1's
  AXI requests are compared, one 128-entry journal) and split (each core has its own context and a
  64-entry ring).
- Store journal with a two-stage address match, an in-flight store table, coalescing with
  read-merge, flash validate and discard, a (42,35) Hsiao check code on every tag with repair of
  validated tags, and a pointer cross-check. An ECC or tag error in an entry of an epoch that is
  closing (its VP taken, its last stores still landing) is handled as an error in validated data.
- Load forwarding with per-byte priority over in-flight stores, the open epoch, the newest
  validated entry and memory.
- Drain engine with INCR bursts of up to four words, eight writes outstanding, correction on
  read-out and containment on an uncorrectable word.
- Register checkpoint with a coalesced log, a one-cycle merge at each validation point, a scrubber
  and a restore streamer that sends two registers per cycle.
- Recovery sequencer with the validation-point triggers (interval 16 to 1,024, watermark, device
  load and device store, trap or SYSTEM instruction, drain request, software force), the 8-cycle
  deferral hold, rollback, restart of a restore, retry limit and escalation.
- Device regions: stores held behind an open device store until its VP, and a replay entry per
  core port that answers a re-executed device load after a rollback, so every device access
  happens once.
- Checker self-test: the injection registers drive every Hsiao decoder, the commit comparator and
  the lockstep AXI request compare through the checkers' own input paths, and the results are
  captured for software. A tag self-test run writes 48 tags into every journal entry through the
  tag write path and reports the entries whose tag checker or error reduction gave a wrong
  verdict.
- APB4 register block with a C header (`sw/srr_regs.h`).

The specification is `doc/interface.rst` for the ports and behaviour and `doc/registers.rst` for
the registers. The design description is `doc/architecture.rst`, and the review of the plan
`doc/design_review.rst`.

## Running it

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible, and from
Debian `gcc-riscv64-unknown-elf`, `qemu-system-misc`, `gdb-multiarch`, `rumur` and `ccache`.
`.ci/run` installs the Debian packages and runs the test command:

```
make lint elab test mutants formal coverage
```

The Makefile runs independent targets in parallel, `JOBS` at a time (the number of cores unless
you set it or pass `-j`). Every Verilator build, every top-level run and every mutant row is a
target of its own, so they share these job slots. When `ccache` is installed, the C++ of the
testbenches is compiled through it, with the cache in `build/ccache` unless `CCACHE_DIR` is set.

Every model of `make test`, `make mutants` and the SVA run of `make formal` is built with
`--x-assign unique --x-initial unique` and starts from a random initial state
(`+verilator+rand+reset+2`). The state is drawn from the run's own seed (its `+seed`, or 1 where
it has none), so the runs differ from one another but every CI run repeats them exactly.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout-size build, and on the full-size build with the checkers; Verible format check. Waivers are in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design at both sizes and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | The unit testbenches under `dv/unit` and every run of `dv/tb/tests.list` on the top-level bench |
| `make mutants` | The 30 rows of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test (see `dv/mutants/README.md`) |
| `make formal` | The SymbiYosys proofs of `dv/formal/srr_proofs.sby` and the cover tasks of the bounded ones, listed under "Proofs" below, and the SVA of the queue, ring and drain proofs in Verilator on random stimulus |
| `make coverage` | Line and branch coverage of `rtl/*.sv` merged from the top-level runs, and the test plan's cover points (`dv/coverage/srr_cover_points.sv`); fails under 90% or on a cover point never hit. No line is excluded |
| `make perf` | Commit-rate loss at interval 256 in both modes with the stall cycles by cause, then the load latency of each source class |
| `make campaign` | The upset campaign: 20,000 single- and double-bit upsets in live journal, checkpoint and core state, each classed corrected, rolled back, escalated, masked or missed (outside CI; `campaign_ci` in the test list is a fixed-seed part of it) |
| `make recovery` | Worst recovery time, error flag to restart of the last core, over the run logs of `make top-test` and `make campaign` |
| `make model` | The two Murphi models in `model/` with rumur (outside CI) |
| `make selftest-coverage` | Yosys synthesis of the Hsiao decoders, the commit comparator, the AXI request compare, a journal tag checker and the tag error reduction, and kyupy stuck-at simulation of the self-test pattern list and the tag self-test steps (outside CI) |
| `make synth` | OpenROAD-flow synthesis of the full-size design for IHP SG13G2, with cell and flop counts per unit and slow-corner setup timing; fails on negative slack (outside CI). `SYNTH_DEPTH=32` synthesizes at the layout depth |
| `make pnr` | OpenROAD-flow layout of each unit at `JournalDepth=32`, then `syn/pnr_report.sh`, which fails on an unrouted net, a router DRC violation, negative setup or hold slack at either corner, or a missing report (outside CI) |
| `make gl-reset` | Icarus simulation of the synthesized netlist from unknown state through a reset; fails on a control output that stays unknown (outside CI) |
| `make gl-program` | The `sort_lockstep` run of the test list on the synthesized netlist in Verilator (outside CI) |

`.ci/run` passed on a clean clone of commit 694c956 with an empty `HOME`: lint and elaboration
clean, the ten unit testbenches passing (the journal and tag self-test benches at both depths),
all 86 top-level runs passing with no known failure, the ten proofs passing and every cover of
their five cover tasks reached, the coverage above its targets, and all 30 mutant rows killed.
It took 10 minutes 48 seconds of wall time and 83 minutes of CPU time (79 user, 3 system) on an
8-core machine with little other work. Later commits change only the README.

kyupy 0.0.6 needs Python 3.12 or later, while the default `python3` here is 3.11, so
`make selftest-coverage` installs kyupy and numba from PyPI into a virtual environment under
`build/fault` made with `python3.13` (set `FAULT_PYTHON` to use another interpreter).

Spike is not served by any package registry here. QEMU's RV32 system emulator stands in for it:
`scripts/golden.py` runs each program on `qemu-system-riscv32` under gdb until its `halt` symbol
and writes the registers and the program's data region, which the testbench compares at the end
of every program run.

A test ends at its own cycle watchdog or at the end of a bounded stimulus loop, and that
decides its result. The wall-clock limits below only stop a hung process, and a run that
reaches one fails. Each lies far above the slowest run of its kind measured on a loaded machine,
so that a slow 2-core machine stays clear of it. `make top-test` prints the wall and CPU time of
every run.

| Limit | Value | Applies to | Slowest measured |
|---|---:|---|---|
| `DV_TIMEOUT` | 3,600 s | One top-level run | `programs_split`, 1,173 s wall, 504 s CPU |
| `UNIT_TIMEOUT` | 1,800 s | Build and run of one unit testbench | journal, 263 s wall, 187 s CPU |
| `MUTANTS_TIMEOUT` | 1,800 s | Build and run of one mutant row | as the unit it mutates |
| `FORMAL_TIMEOUT` | 2,400 s | One SymbiYosys task, and the SVA run | `journal_split`, 216 s CPU |
| `scripts/golden.py` | 120 s | One QEMU run of a program | 3 s wall |

### CI time

`.ci/run` must pass within 120 minutes on a 2-core machine and aims at 30 minutes on 8 cores.
On 2 cores it is bound by CPU time, so the table gives CPU time. Unless the last column says
otherwise, the figures were taken with `JOBS=2` in a fresh build folder with an empty `ccache`,
on an 8-core machine shared with other builds at a load average of 15 to 30. Under that load a
process takes more CPU time than on an idle machine, and repeated runs differ by up to a quarter.

| Work | CPU time | Measured by |
|---|---:|---|
| Whole `.ci/run`, 8-core machine with little other work | 83 min, 10 min 48 s wall | `time .ci/run` on a clean clone of 694c956 with an empty `HOME` |
| Whole `.ci/run`, 8-core machine shared with layouts and other runs at a load average of 12 to 27 | 155 min, 91 min 4 s wall | `time .ci/run` on a clean clone of a047d3c with an empty `HOME`, passing with 84 top-level runs and one known failure |
| Whole `.ci/run`, 2 cores (`taskset -c 0,1`, `nproc` 2) on the same machine | 100 min, 50 min 27 s wall | `time .ci/run` on a clean clone of 3deca06 with an empty `HOME`, passing |
| Top-level runs, all 80, in that `.ci/run` | 59 min | the times `make top-test` printed |
| Lint | 0.8 min | `make lint` under `/usr/bin/time`, earlier measurement |
| Elaboration at both sizes | 0.3 min | `make elab` under `/usr/bin/time`, earlier measurement |
| Ten unit testbenches, build and run | 10.8 min | `make unit-<name>` under `/usr/bin/time`, one unit at a time |
| Of which the journal and the tag self-test | 3.1 min, 1.9 min | as above |
| Programs and golden state | 0.6 min | `make dv-programs dv-golden` under `/usr/bin/time` |
| Top-level bench, Verilator | 6.6 min | Verilator's own report in `make dv-sim` |
| Top-level bench, C++ | 16.3 min | `make dv-sim` under `/usr/bin/time`, less the two lines above |
| Top-level runs, all 60 | 101.8 min | the times `make top-test` prints |
| Longest top-level runs | `programs_split` 199 s, `vp_error` 171 s, `programs_lockstep` 144 s, `reset_traffic` 142 s, `reset_first_cycle` 142 s | as above |
| 30 mutant rows | 6.2 min | `make mutants` on a clean clone, earlier measurement (`dv/mutants/README.md`) |
| Proofs, cover tasks and SVA run | about 16 min | `make -j2 formal` and the two `journal_wrap` tasks, earlier measurement ("Proofs") |

A top-level run costs about 0.42 ms of CPU time per cycle. A profile of `crc_lockstep` (`perf
record`) puts 16% of it in reads of the 772 signals that the bench can force (the journal tag
fields and checkpoint slots of the upset sites, and the port and APB drivers), because Verilator
checks for a force on every read of such a signal. Compiling the fast code of the bench at `-O1`
instead of `-Os` shortened its C++ build to 11.8 CPU minutes, but `matmul_lockstep` then took
51 s instead of 37 s, so the bench stays at `-Os`.

The 2-core `.ci/run` of the table ran alone on its two cores, with no other build on the
machine. The other rows were measured one target at a time
before the random initial state and the journal bench at depth 32 came in, and add up to about
160 CPU minutes. The coverage merge has not been timed.

## Proofs

`make formal` runs one SymbiYosys task per proof and one cover task per bounded proof, in
parallel, and fails on a counterexample, an undecided result, an error or a cover that is not
reached (`make formal-<task>` runs one). An unbounded proof uses abc pdr. A bounded proof checks
every cycle from reset up to its depth, so it says nothing about behaviour that first appears
later. Its cover task runs the same harness in SymbiYosys cover mode to the same depth and prints
the cycle at which each cover is first reached. The properties of the queue, ring and drain
proofs also run as concurrent assertions in `make formal-sim` on random stimulus, and those of
the other proofs are concurrent assertions in the bound checkers listed below.

| Task | Property | Design and size | Engine | Depth | CPU time | Result |
|---|---|---|---|---|---|---|
| `fifo` | Order, occupancy and no loss or duplication | `srr_core_port_fifo`, depth 4 | abc pdr | unbounded | 3 s | passes |
| `skid` | Order, hold and progress | `srr_mem_port_skid` | abc pdr | unbounded | under 1 s | passes |
| `pending` | Order and the check of every store commit | `srr_commit_pending_queue`, depth 4 | abc pdr | unbounded | 64 s | passes |
| `ring` | Claim accounting and pointers | `srr_journal_ring`, 8 entries | abc pdr | unbounded | 125 s | passes |
| `journal_lockstep`, `journal_split` | At most one owner per word and ring: an open entry, or a store that has decided to allocate and is in the select, read, merge or write stage | `srr_journal` with its tags, ring, in-flight table and banks, 4 entries, two word addresses, one mode per task | smtbmc (boolector) | 13 cycles | 32 s, 216 s | passes |
| `journal_wrap` | The same, on a ring that wraps onto slots freed by the drain | As `journal_split`, with core 1 silent and stores only | smtbmc (boolector) | 16 cycles | 182 s | passes |
| `drain_lockstep`, `drain_split` | Every beat that memory takes is the next validated entry of its ring, with its address, strobes and data, so each entry drains once and in ring order. A burst keeps to one ring and one page, WLAST ends it, and its beats follow its AW. A device entry is a single beat, alone in flight. The drain reads only validated entries of the bank's own slots. Each free returns exactly the entries of the oldest answered write of its ring, whatever the response, so an entry leaves the ring only after it has been written | `srr_drain` with a model of the journal at its interface, 4 entries, rings that start at any position, one mode per task, a memory that answers B at any time with OKAY, SLVERR or DECERR | btormc | 13 cycles (lockstep), 14 (split) | 130 s, 302 s | passes |
| `recovery` | The last core of a context restarts within 48 cycles of the error flag, taken as the cycle before the report reaches the sequencer, or of the latest error that restarts the restore | `srr_sequencer` and `srr_checkpoint` with its restore streamers | abc pdr | unbounded | 51 s | passes |

The CPU times come from one `make -j2 formal` on an 8-core machine that ran about twenty other
jobs, and are up to twice those of an earlier run on a 2-core machine. That run, with the four
cover tasks of the other bounded proofs (21 s, 25 s, 19 s and 18 s) and `formal-sim`, took 12 min
21 s of CPU time and 15 min 36 s of wall time. `journal_wrap` was added after it and measured
with `make formal-journal_wrap` and `make formal-journal_wrap_cover` (182 s and 26 s), so all of
`make formal` comes to about 16 minutes of CPU time on that machine.

The drain rows come from a later `make formal JOBS=2` on the same machine at a load average of
about 34, after the drain harness gained the ring start and the free check and the split task
its fourteenth cycle. Every task and cover passed. That run took 22 min 20 s of CPU time for the
proofs and covers and 28 min 23 s of wall time, and the other tasks took up to 1.7 times their
figures above (`journal_wrap` 308 s, `ring` 112 s, `recovery` 101 s).

Each bounded task has a cover task of the same name with `_cover` added. Cycle 0 is the reset
cycle.

| Cover task | Cover | First reached at cycle |
|---|---|---|
| `journal_lockstep_cover`, `journal_split_cover` | A store coalesces onto a store still in the in-flight table (`journal_coalesce_inflight`) | 6, 6 |
| | A discard waits behind a closing epoch (`journal_discard_behind_close`) | 8, 8 |
| | A store coalesces into an open entry (`journal_coalesce_open`) | 9, 9 |
| | An open entry sits beside a validated entry of the same word and ring (`journal_open_beside_validated`) | 12, 12 |
| `journal_wrap_cover` | The four covers above | 6, 8, 9, 12 |
| | An open entry sits in a slot freed after its ring wrapped (`journal_open_after_wrap`) | 15 |
| `drain_lockstep_cover`, `drain_split_cover` | Memory takes a beat (`drain_first_write`) | 9, 9 |
| | Memory takes the beat of a device entry (`drain_device_write`) | 9, 9 |
| | Memory takes a beat of the second ring (`drain_second_ring`, split only) | 9 |
| | Memory takes a beat from a ring position past the end of the ring (`drain_wrapped_beat`) | 10, 10 |
| | A second entry of a ring is written while the first still waits for its free (`drain_two_in_order`) | 10, 10 |
| | A burst of two or more beats ends (`drain_burst`) | 10, 11 |
| | The journal holds a free back (`drain_free_held`) | 11, 11 |
| | Entries are freed after an SLVERR or DECERR answer (`drain_slave_error_freed`) | 11, 11 |
| | A free empties ring 0 (`drain_ring_empty`) | 11, 11 |
| | A free returns the entries of a burst (`drain_burst_freed`) | 12, 13 |

The inputs are free, apart from what the specification promises of them:

- Ports reserve a store only with journal space, hold at most 4 stores, accept no store behind an
  open device store, and stay squashed from a discard until the journal has applied it (the real
  squash lasts until the restart). In lockstep core 1 is silent. A word is a device word or not
  for the whole trace, and so is the mode, because both change only with the journal empty.
- A VP needs every store of the context decided and no open decode, and never meets a discard.
- The journal model of the drain proof validates any number of entries of a ring at a time, up to
  the ring's size, with free address, strobes and device bit. It holds a validated entry unchanged
  until the drain frees it, answers a granted read two cycles later as a bank does, and grants
  reads and holds frees at any time. Each ring starts at any position, which changes only in
  reset, because the drain must work from wherever the journal's head stands. The journal itself
  starts at position 0, which is one of these. The low four data bits of an entry name its ring
  and its place in the ring, so every beat matches exactly one entry. In the proof every other
  data bit is zero and only the low 11 address bits are free, which already reach across a page,
  because no decision of the drain reads the data. Yosys then removes the flops that can only hold
  a constant, among them the upper bits of the beat buffers and the transaction table, which have
  no reset and are read only after they are written. `make formal-sim` runs the same harness with
  full data and addresses.
- Each core of the recovery proof halts at most two cycles after abort, at any time after halt,
  and runs again after its restart. No commit record or trap report of a core arrives while it
  is halted, which leaves out records still in the stagger line at the halt and so only removes
  escalations. START comes once, RESUME only when drained. Error reports and the journal and
  port status are free.

The journal model states the journal's own promises at the drain interface, so the drain proof
is sound as long as the journal keeps them. The journal side is checked by the `ring` proof
(pointers and counts), the `journal_*` proofs (a store changes only an open entry of its word)
and, in simulation, by `a_drain_slot_bank`, `a_drain_grant_requested`, `a_drain_data_latency`,
`a_free_validated_only`, `a_coalesce_into_open` and `a_land_at_tail` of `srr_journal_checker`.

These parts are replaced by models in `dv/formal`, because the properties do not depend on them
and the full versions make the proofs too slow:

| Model | Replaces | Used in | Reason it is sound here |
|---|---|---|---|
| `srr_drain_journal_model.sv` | `srr_journal` | drain | See above |
| `srr_clock_gate_formal.sv` | `srr_clock_gate` | journal, drain | The latch form of the gate, which Yosys turns into an enable (`formalff -declockgate`). With enables from rising-edge logic it behaves as the falling-edge flop of the RTL gate |
| `srr_hsiao_enc_formal.sv`, `srr_hsiao_dec_formal.sv` | The Hsiao codecs | journal, drain | No upset is injected, so every word decodes clean. The codecs have their own unit test (`make unit-hsiao`) |
| `srr_journal_repair_formal.sv` | `srr_journal_repair` | journal | A repair starts only from a tag check error, which needs an upset |
| `srr_ram_1p_formal.sv` | `srr_ram_1p` | journal | Every read returns any value |
| `srr_checkpoint_file_formal.sv` | `srr_checkpoint_file` | recovery | Every read returns any code word and every flag any value, so the restore timing holds for any file contents, corrected and double errors included |

In the journal tasks every cover is reached by cycle 12, so a depth of 13 reaches them. A ring
that wraps onto freed slots needs more, because the store that lands in a freed slot must wait
for a free, which comes only after the ring's first store has landed and been validated. In
split mode, with 2 entries per ring, this first happens at cycle 15. A proof of `journal_split`
to a depth of 16 had not finished cycle 13 after 10 minutes of wall time, so `journal_wrap`
reaches the case with a smaller environment instead: core 1 is silent and every request is a
store, which leaves out the meetings of the two rings and of loads in the pipeline.
`journal_split` checks those to 13 cycles. In a lockstep ring of 4 entries the case is not
reached by cycle 16.

Because the rings start at any position, a beat from a ring position past the end of the ring is
reached at cycle 10 in both drain tasks. The free of a burst (`drain_burst_freed`) comes at cycle
12 in lockstep and 13 in split mode, so the split task runs to a depth of 14 and the lockstep task
to 13. At 13 cycles the split task passed a drain that freed one entry too few after a burst, which
the lockstep task and the split task at 14 cycles reject (`drain_free_answered`). A slot that is
used again after its free is not reached: a cover run of the split harness found none by cycle 15.
`make formal-sim` counts wrapped beats and fails without them.

The drain proofs are not unbounded. On the harness as it was before the rings could start at
any position, abc pdr had not decided `drain_lockstep` after 1,000 s of its own time (frame 21)
or `drain_split` after about 500 s (frame 17). k-induction (smtbmc `prove` with yices, depth
24) fails its induction step on `drain_burst_in_page`, because from an unreachable start state a
lane issues a burst across the end of a page. Closing the proof would need helper invariants
that tie the harness queues to the transaction table, the beat buffers and the read and planning
pipelines of both lanes, and these have not been written.

The recovery proof also passes with a bound of 29 cycles and fails with 28, so within its
environment no recovery takes more than 29 cycles from the flag to the last restart. `make
unit-sequencer` measures 27.

The same properties are concurrent assertions in these bound checkers, listed in
`rtl/sva/srr_sva.f` and in the file lists of the unit testbenches:

| Checker | Bound to | Assertions | Run by |
|---|---|---|---|
| `srr_journal_owner_checker` | `srr_journal` | No store that will allocate meets an open entry of its word and ring, or another such store. Together with `a_one_open_per_word` at the landing this is the ownership rule of the proof. Entries whose tag code fails are left out, since an upset open tag rolls back | `make unit-journal`, top-level runs |
| `srr_drain_order_checker` | `srr_drain` | Every W beat is the next validated entry of its ring (address and strobes equal to its tag, position below `start`). Every B answers a burst whose beats have all been handed to the W channel, and a free returns exactly the entries of the oldest answered burst of its ring, so no entry is freed before its B or by the B of another write | `make unit-drain`, top-level runs |
| `srr_recovery_checker` | `srr_sequencer_context` | The last core restarts within 48 cycles of the flag, counted as in the proof | `make unit-sequencer`, top-level runs |

## Measured results

| Figure | Target | Measured | Target met | Measured by |
|---|---|---|---|---|
| Commit-rate loss, lockstep, interval 256, one store in four instructions to consecutive words, 20-cycle write latency, 8 writes outstanding | under 2% | 0.00% | yes | `make perf` |
| Commit-rate loss, split, interval 256, each core one store in four instructions to consecutive words, 20-cycle write latency, 8 writes outstanding | under 2% | 0.00% (both cores). The drain packs the consecutive words into 4-beat bursts. Eight writes of about 20 cycles carry at most about 0.4 single-beat writes per cycle, less than the 0.5 stores per cycle of the two cores, so in split mode stores that share no burst lose about a quarter of the commit rate with any design | yes | `make perf` |
| Load latency, AR to R handshake, journal sources only | none | 6 to 11 cycles by source class (table in `doc/interface.rst`) | | `make perf` |
| Drain rate, sequential addresses, 20-cycle write latency, 8 outstanding | none | 0.988 (lockstep), 0.995 (split) beats per cycle | | `make unit-drain` |
| Recovery, error flag to restart of the last core, top level | 48 cycles | 26 cycles, worst of 370 rollbacks in the 33 top-level runs with rollbacks of that `.ci/run` (in `campaign_ci`, flag from the commit compare). An earlier run of the 16 shards of `make campaign` with the top-level runs of its time gave the same worst over 5,893 rollbacks | yes | `make recovery` after `make top-test` or `make campaign` |
| Recovery, error flag at the last restore beat to restart | 48 cycles | 22 (lockstep), 20 (split) | yes | `make unit-sequencer` |
| Upsets corrected, rolled back or escalated | at least 99.9% of 20,000 | 100.000% of 20,000 counted upsets, all 16 shards run to their end and passing their own outcome checks: 7,746 corrected, 5,570 rolled back, 6,684 escalated, 0 masked, 0 missed, and 6,594 more upsets dead and not counted. Run on the RTL of commit 5a6331b, before the in-flight table change and the fix of R30 | yes | `make campaign` |
| Run time of the campaign, 16 shards of 1,250 injections | none | 61 min wall on 8 cores shared with a `.ci/run` and other builds | | `make campaign` |
| Stuck-at faults of the checkers detected by the self-test patterns | 95% | 97.30%, 186,068 of 191,234 (journal decoders 97.72%, checkpoint decoders 97.85%, commit comparator 99.16%, AXI request compare 96.99%, 128 tag checkers 98.90%, tag error reduction 72.70%, its 30 word-address cones 95.69%) | yes | `make selftest-coverage` |
| RTL line and branch coverage over the top-level runs | 90% each | 98.6% of lines (2,968 of 3,009), 97.6% of branches (2,037 of 2,088); the five cover points are hit 17 to 8,572 times | yes | `make coverage` |
| Mutants killed | 30, at most 2 waived | 30 of 30 killed, none waived, none proved equivalent | yes | `make mutants` |
| Cells, full size | about 55,000 (plan) | 137,532 | no | `make synth` |
| Flops, full size | about 16,500 (plan) | 23,390 | no | `make synth` |
| Worst setup slack, slow corner, before placement | 0 or more | +1.370 ns (tag repair decode to the tag check bits) | yes | `make synth` |
| Control outputs known after a reset from unknown state, synthesized netlist of commit 6a3f37b | every one | 27 of 27 | yes | `make gl-reset` |
| Top-level program run on the synthesized netlist of commit 6a3f37b | passes | `sort_lockstep` passes | yes | `make gl-program` |

### Synthesis by unit

`make synth` keeps the module hierarchy (`SYNTH_HIERARCHICAL`) and `syn/synth_report.sh` adds
the local counts of every kept module to its unit by instance path. It fails if the units do not
sum to the design's totals, or on negative setup slack. Clock gates count as cells. The table
gives three `make synth` runs at full size: before and after the area changes listed below the
table (+1.949 ns and +1.979 ns of slack), and the present design, the RTL of commit 6a3f37b
(+1.370 ns). The last run adds to the second the self-test multiplexers of both comparators, tag
repair, the (42,35) tag code, the device replay entry, the drain stop, the memory port's hold,
the tag self-test, the close-window classing, the VP hold on an open tag error, the held B and R
beats toward core 1, the watermark clipped to the ring size, the ERR_COUNT event, the drain wait
for owed responses, the mode copies of the sequencer, forwarding and the commit interface, the
self-test copies of the register block and the glue of `srr_top` moved into the sequencer and the
commit interface. Its worst path runs from the tag repair's decode into the tag check bits of
every entry.

| Unit | Cells before | Flops before | Cells after | Flops after | Cells now | Flops now | Clock gates now |
|---|---:|---:|---:|---:|---:|---:|---:|
| Journal tag array | 34,147 | 5,120 | 32,008 | 5,120 | 33,929 | 5,888 | 128 |
| Journal pipeline and banks | 13,611 | 1,392 | 13,407 | 1,392 | 18,058 | 1,699 | 0 |
| Load forwarding | 13,369 | 1,259 | 10,546 | 792 | 10,484 | 833 | 0 |
| Drain engine | 16,814 | 2,132 | 12,308 | 2,132 | 16,421 | 2,132 | 16 |
| Memory port | 1,101 | 407 | 1,101 | 407 | 1,267 | 417 | 0 |
| Core ports and lockstep mirror | 11,431 | 1,863 | 11,481 | 1,863 | 12,484 | 2,062 | 0 |
| Commit interface | 6,656 | 1,967 | 6,656 | 1,967 | 7,445 | 1,968 | 0 |
| Register checkpoint | 17,087 | 5,725 | 17,087 | 5,725 | 17,961 | 5,725 | 128 |
| Recovery sequencer | 5,052 | 273 | 4,676 | 273 | 5,297 | 248 | 0 |
| APB registers | 7,852 | 1,257 | 7,852 | 1,257 | 14,182 | 2,416 | 0 |
| Top and reset synchronizer | 3 | 2 | 3 | 2 | 4 | 2 | 0 |
| Total | 127,123 | 21,397 | 117,125 | 20,930 | 137,532 | 23,390 | 272 |

Units that a change does not touch can differ between two runs by over a thousand cells, because
the flow's optimization does not give the same netlist for a changed design.

`make synth` also reports the worst path of three groups that start at the tag flops or end in
the same cycle as the tag checks. All three meet the clock with more slack than the worst path.

| Path group | Path | Worst setup slack |
|---|---|---:|
| `open_tag_vp_hold` | A tag field flop, its tag check, the open-error reduction of its bank and the journal's decode-busy report, then the sequencer's context logic into its held log report (`hold_q`) | +2.753 ns |
| `tag_selftest_write` | The tag self-test's write flop, the field multiplexer, the field encoder and the check-bit XOR into a tag check-bit flop | +4.461 ns |
| `tag_check_inflight` | A tag field flop, its tag check, the tag error reduction and the intake pick and accept of the journal into a flop of the in-flight store table (`valid_q`) | +4.736 ns |

The in-flight table writes the picked request, its age and its merge state into its lowest free
entry in every cycle, and only the valid bit waits for the accept. An entry's fields are read
only while it is valid, and `a_base_entry_valid` in `srr_journal_checker` checks this for the
read by index. The last group is still the journal's worst path in layout: -0.13 ns after global
routing at `JournalDepth=32` (see "Layout by unit"), into the in-flight compare of the picked
word.

These changes removed logic that carried no function. No feature or check was dropped.

- The tag array decodes each ring's head, start and tail into position ranges once per ring,
  instead of comparing every slot's position with the pointers, for both the state cross-check
  and the entries freed by the drain. The address of a tag error is reduced once per bank and
  then given to the ring that owns the bank. The tag of every written entry is still checked in
  every cycle.
- The journal's match stage selects the open entry of a load's word for its stores anyway, so it
  hands that slot and mask to forwarding with the load, and forwarding no longer selects it again.
- A load that waits for an older validated entry no longer keeps a 128-bit vector of slots to
  watch. It counts down the entries that were validated at its lookup, since they drain in ring
  order. This removes 512 flops and can make such a load wait a little longer.
- The drain's beat buffers are written through `srr_clock_gate` instead of an enable mux per bit,
  and the split-mode lane no longer has a write path from the other bank, which it never reads.

The units that stay far above the plan do so for these reasons:

- Journal tag array: every entry carries a 30-bit comparator for the two-stage match and the
  syndrome tree of its (42,35) tag code, checked in every cycle, which with the flag updates come
  to about 215 cells per entry on top of its 46 flops, while the plan counted 40 flops and
  nothing else. The tag code replaced a single parity bit, which let two flipped bits pass.
- Register checkpoint: the 4,992 slot flops are as planned, and two 32-to-1 word reads per file
  for the two-register restore beats add the rest.
- Drain engine: each bank has a (75,67) decoder and a 64-to-1 tag read for burst planning, and
  each lane an 8-beat buffer of 67 bits.
- Load forwarding and the journal pipeline: the per-entry classification of the match vector, the
  slot encoders and the bank read paths are needed for the 128-entry lookup.
- Core ports, commit interface and APB registers: these were not reworked here, and their
  queues, stagger lines and 23 saturating counters are mostly flops with enable muxes.

### Layout by unit

The design is far past the 40,000 cells at which a layout may run at a reduced size or unit by
unit. Synthesis at `JournalDepth=32` gives 97,877 cells, and an earlier layout of the whole
design at that depth did not finish routing on 2 cores, so `make pnr` lays the design out one
unit at a time at `JournalDepth=32`. Every unit uses the same `syn/config.mk` and
`syn/constraint.sdc`. `SRR_UNIT` selects the module that is the top of a run and `PNR_UNITS`
lists the units of `make pnr`, which runs the flow to the end for each unit and then
`syn/pnr_report.sh`. The units are independent, so `make pnr` runs `PNR_JOBS` of them at once (4
unless you set it), each with its own log in `build/pnr/pnr-<module>.log`. You can run a single
unit with `make -C syn pnr-<module> BUILD=<folder>`. Besides routing and slack, the report fails
a unit in which a data port lacks either a minimum or a maximum delay in the constraints as the
flow applied them (`syn/final_summary.tcl`).

Cells and flops per unit at `JournalDepth=32` come from `make synth SYNTH_DEPTH=32` on the RTL of
commit 6a3f37b, which hierarchically synthesizes the whole design at that depth, sums the units
with `syn/synth_report.sh` and gives +1.737 ns of setup slack at the slow corner before
placement.

| Unit | Module | Cells | Flops |
|---|---|---:|---:|
| Journal (tag array, pipeline and both banks) | `srr_journal` | 21,760 | 3,061 |
| Register checkpoint | `srr_checkpoint` | 17,971 | 5,725 |
| APB registers | `srr_apb_regs` | 14,093 | 2,416 |
| Core ports and lockstep mirror | 2 x `srr_core_port`, `srr_lockstep_axi` | 12,497 | 2,062 |
| Drain engine | `srr_drain` | 9,392 | 2,128 |
| Load forwarding | `srr_forward` | 8,112 | 829 |
| Commit interface | `srr_commit_if` | 7,445 | 1,968 |
| Recovery sequencer | `srr_sequencer` | 5,327 | 248 |
| Memory port | `srr_mem_port` | 1,276 | 417 |
| Top and reset synchronizer | `srr_top`, `srr_reset_sync` | 4 | 2 |
| Total | | 97,877 | 18,856 |

The journal unit holds both banks, and each bank is one RM_IHPSG13_1P_64x64_c2_bm_bist macro.
At a depth of 32 a bank has 16 rows, and `srr_ram_1p` uses the low 16 rows of the 64-word macro
(the upper address bits are 0). The BIST inputs are tied inactive and `A_DLY` is tied high. The
journal core is 1,260 by 1,960 um, wide enough for a 784 um macro and its 40 um halo. The macro
placer puts the macros at the top and bottom edges, so the journal's 2,739 pins are kept to the
left and right edges. `srr_sequencer`, `srr_lockstep_axi`, `srr_forward` and `srr_drain` have
1,400 to 2,600 pins and are sized by a core utilization of 25%, and the other units by 45%.
`srr_reset_sync` holds two flops, so its core is set to 100 um square, which leaves room for the
power ring and the TopMetal stripes. In every unit the core is 20 um inside the die for the power
ring.

The power grid is the platform's, with a grid over each macro that joins its `VDD!`,
`VDDARRAY!` and `VSS!` pins on Metal4 to TopMetal1 through Metal5 stripes at a 10 um pitch
(`syn/pdn.tcl`).

Each port of a layout leaves 30% of the period to the logic outside it, with a minimum input
delay of 0.3 ns. The ports of a unit are timed against a clock pin of the unit's own clock tree,
because the neighbouring units launch and capture on the same tree. The self-test ports run from
flops of `srr_apb_selftest` through the unit to its result flops, so they get 20% of the period
before the unit and 10% after it. A path with logic on both sides of a unit boundary is timed only
in a layout of the whole design, which has not been run. The resizer may add hold buffers up to
60% of the instances instead of 20% (`syn/hold_buffers.tcl`), because a small unit that registers
its inputs directly needs about one hold buffer per input bit.

The table gives the units that have been laid out to the end, each with
`make -C syn pnr-<module> NPROC=2` on a shared 8-core machine and then
`syn/pnr_report.sh`, and the commit whose RTL it was run from. The slack figures are the worst of
the unit at each corner after the final report's extraction. Hold is repaired with a margin of
0.2 ns (`HOLD_SLACK_MARGIN`). The rows are filled with fill cells alone (`FILL_CELLS` in
`syn/config.mk`). With the platform's decap cells added, the kit's KLayout DRC (`run_drc.py` with
`--disable_extra_rules --no_density`) found no violation in `srr_mem_port` and in
`srr_lockstep_axi` from 127a9ad, but two violations of rule M1.b in `srr_lockstep_axi` from
5f25d49, each where a `sg13g2_decap_4` abuts a `sg13g2_and2_1`. The layouts of `srr_core_port` and
`srr_lockstep_axi` from 2abb738 and of `srr_sequencer` and `srr_commit_if` from 6a3f37b were
filled with fill cells alone, and the KLayout DRC finds no violation in any of them. The layout of `srr_apb_regs` from
9898b0e was filled with fill cells alone, and the KLayout DRC has not been run on it. The KLayout DRC is not part of `make pnr`. The fill step comes
after routing and changes neither the routing nor the timing.

| Unit | RTL of commit | Cells | Area (um²) | Nets routed | Unrouted | Router DRC | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) | Met |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `srr_mem_port` | 4aee7d9 | 2,400 | 48,227 | 2,586 | 0 | 0 | +2.876 | +0.380 | +3.486 | +0.172 | yes |
| `srr_core_port` | 2abb738 | 6,813 | 105,190 | 7,192 | 0 | 0 | +0.713 | +0.380 | +2.624 | +0.155 | yes |
| `srr_lockstep_axi` | 2abb738 | 5,652 | 97,103 | 6,470 | 0 | 0 | +0.494 | +0.412 | +2.543 | +0.141 | yes |
| `srr_sequencer` | 6a3f37b | 7,224 | 80,318 | 7,881 | 0 | 0 | +0.327 | +0.441 | +2.500 | +0.146 | yes |
| `srr_reset_sync` | 3ee1b9f | 12 | 229 | 14 | 0 | 0 | +5.984 | +0.780 | +6.592 | +0.186 | yes |
| `srr_apb_regs` | 9898b0e | 20,018 | 323,767 | 20,226 | 0 | 0 | +0.028 | +0.356 | +0.571 | +0.164 | yes |
| `srr_checkpoint` | 78fed6e | 26,557 | 549,926 | 26,617 | 0 | 0 | +0.735 | +0.582 | +2.755 | +0.171 | yes |
| `srr_drain` | 78fed6e | 15,326 | 276,700 | 16,275 | 0 | 0 | +0.253 | +0.533 | +2.820 | +0.145 | yes |
| `srr_commit_if` | 6a3f37b | 14,049 | 255,957 | 14,872 | 0 | 0 | +0.329 | +0.396 | +2.487 | +0.148 | yes |

Cells include the hold buffers and any macros, and leave out fill cells. The RTL of every unit
in the table is that of the present design. `srr_core_port` is laid out alone, and `srr_top` has
two of them. The layouts of `srr_sequencer` and `srr_commit_if` report every data port with both
a minimum and a maximum delay (1,413 and 1,876 ports). The other runs were made before the
port-delay check was added to `syn/pnr_report.sh`, so their reports have no port-delay line.
Each layout's port delays come from the same `syn/constraint.sdc`, which sets both on every data
port.

`srr_reset_sync` is constrained like every other unit, with its reset input timed as a data
input. Its layout therefore checks the path between its two flops, the path from the second flop
to `rst_no`, and recovery and removal at the reset pins of both flops against the input budget.
In the system the release of `rst_ni` is asynchronous, and the synchronizer is there to absorb a
release close to a clock edge, so the recovery and removal checks stand for no real path. The hold repair put a delay cell on `rst_ni` for the
removal check and one on `rst_no`.

The worst setup path of `srr_sequencer` runs from an error report (`lockstep_seq_error_i`)
through the error merge of context 0 and the VP decision to `seq_journal_validate_o` with no flop
inside the unit, so under the port budgets it gets 40% of the period. The unit takes
CTRL.MODE and INTERVAL through flops of its own, so that the mode does not steer the routing on
such a path. In the whole design the reports come from flops of the reporting units and the VP
goes to the journal and the checkpoint files, so the path is one of those listed under "Timing
across unit boundaries" in the known issues.

The self-test output `apb_selftest_o` of `srr_apb_regs` has 20% of the period inside the unit.
Every bit of it therefore leaves a flop of its own, which drives nothing else and is placed by
its pin. Each copy is loaded in the same cycle as the register that it copies, and the copies
add 824 flops. The die grew from 253,878 um² to 323,767 um² with them. Such a short path needs delay cells to meet
hold at the fast corner, and the hold repair adds them until the setup slack at the slow corner
is nearly spent, so the worst setup path of the unit (+0.028 ns) runs from a copy flop
(`request_leader_q`) through two delay cells to `apb_selftest_o`. Its worst path between flops
has +3.83 ns. The unit had 1,592 flops before this change and has 2,416 in the synthesis of its
layout run, and the synthesis figures above (see "Synthesis by unit") predate it.

Two units did not finish.

- `srr_journal`: on the floorplan of 78fed6e (a 1,260 by 1,360 um core, pins on Metal3) the worst
  setup slack was -0.13 ns after global routing, from a tag flop through its check encoder, the
  tag error reduction and the intake pick into `match_q`, and the first two detailed routing
  iterations left 60,085 and 38,356 violations, nearly all shorts and spacing faults on Metal2,
  in two hours on 3 threads. On the floorplan in `syn/config.mk` now (a 1,960 um tall
  core, pins on Metal3 and Metal5, repair to a 0.2 ns margin) global routing ended at +0.12 ns
  with no failing endpoint, and the first detailed routing iteration left 64,092 violations. That
  run was stopped there, so the journal has no routed result. A third run with a placement
  density of 0.30 reached -0.04 ns after global routing and was stopped in its first detailed
  routing iteration.
- `srr_forward`: forwarding now takes the mode through a flop of its own, tests the device
  window against registered state and forms its error report from registered decode verdicts,
  which takes the earlier worst paths from `cfg_i` and `journal_rings_i` to
  `forward_port_device_addr_o` off the ports. A Yosys
  equivalence check (ABC `dprove`) at depths 8 and 32 shows the unit equal to the earlier one at
  its ports, given the mode copy. After detailed placement the worst setup slack is -0.24 ns
  (total -0.45 ns), against -1.46 ns (total -44.2 ns) before, on a path from `journal_rings_i`
  to `forward_port_device_issue_o` with no flop inside the unit. The unit has not been laid out
  to the end.

### Gate-level checks

Two targets outside CI simulate the netlist that `make synth` writes (`1_2_yosys.v` in the flow's
results folder). `GL_NETLIST` names another netlist. Both targets fail when the netlist is
missing, so you must run `make synth` first. Both simulations are zero-delay. Both pass with the
figures below on the full-size netlist of the RTL of commit 6a3f37b (see "Synthesis by unit").

| Target | Simulator and models | Check | Result |
|---|---|---|---|
| `make gl-reset` | Icarus with `-gno-specify`, the PDK's standard-cell Verilog and the vendor model of the SRAM macro (`FUNCTIONAL`) | Every flop starts unknown and every input is idle. The clock runs 4 cycles with reset released, then reset is asserted for 8 cycles and released. The 27 control outputs must be known in the last reset cycle and in each of the 64 cycles after the release: the valids and readies of both core ports and the memory port, PREADY, PSLVERR, the abort, halt, beat valid and restart of both restore ports, the interrupt and the reset request | passes. 22 of the 27 outputs are unknown before the reset, and all 27 are known from the last reset cycle on |
| `make gl-program` | Verilator, with cell models that Yosys writes from the typical Liberty file and the vendor model of the SRAM macro (`FUNCTIONAL`) | The `sort_lockstep` run of `dv/tb/tests.list` on the top-level testbench (`GL_TEST` names another run of the `program` test), with the golden-state compare and the reference model's checks | passes. The program halts at cycle 408,872, and at cycle 409,033 the journal has drained, both cores match the golden registers and the 2,292 golden words, and the reference model counts 0 errors over 352 VPs, 4,212 write beats and 21,589 loads |

The top-level testbench reaches into the RTL hierarchy for its directed tests, the upset campaign
and its stall counters. Built with `SRR_GATE_LEVEL` defined, it leaves these out and runs the
`program` test alone. The bound checkers and cover points are not compiled. The reference model
still takes the VP and discard events from the ports of `u_sequencer`, which the hierarchical
netlist keeps under the same names.

Verilator cannot read the PDK's cell models, which are built from primitives, so the cells come
from the Liberty file through Yosys (`read_liberty`). Yosys leaves out the clock gate
`sg13g2_lgcp_1`, whose function is a state table, so `dv/gl/sg13g2_lgcp_1.v` gives that table's
latch and AND gate. On an 8-core machine with a load average near 25, the build of
`make gl-program` once took 31 minutes in Verilator (560 CPU seconds) and about 20 minutes of C++
compilation with 2 jobs. On the netlist of commit 6a3f37b the run took 46 seconds (43 CPU
seconds). An earlier netlist, run by hand with `+verilator+rand+reset+2 +verilator+seed+7`, which
starts every flop of the netlist from a random value, passed with the same figures.

## Release status

The block is not released. A release needs `make pnr` to finish with every net routed, no router
DRC violation and no negative setup or hold slack at both corners, and a known-issues list with
no data corruption, no hang and no missing feature. Of the layout, `srr_mem_port`,
`srr_core_port`, `srr_lockstep_axi`, `srr_sequencer`, `srr_apb_regs`, `srr_reset_sync`,
`srr_checkpoint`, `srr_drain` and `srr_commit_if` meet this, and the journal and `srr_forward` do
not (see "Layout by unit"). `make synth`, `make gl-reset` and `make gl-program` pass on the present
RTL (see "Measured results" and "Gate-level checks").

## Known issues

Each line names a failing test, a missed target or a feature not yet built, with its reason.
A failing top-level run is also listed in `dv/tb/known_failures.list`, which `make test` reports
as KNOWN without failing. No run is listed there now.

| Item | Kind | Reason |
|---|---|---|
| Cells 137,532 and flops 23,390 against the plan's 55,000 and 16,500 (`make synth`) | missed budget | The plan counted flops and enable muxes but no per-entry logic. The units that stay far above it are explained under "Synthesis by unit" |
| Timing changes without review | not reviewed | The self-test copies of `srr_apb_regs`, the mode copies of `srr_forward` and `srr_commit_if`, the registered decode verdicts of forwarding, and the port squash and port stream selection moved out of `srr_top` have had no independent review. Yosys equivalence checks of `srr_apb_regs` and `srr_forward` against their earlier RTL passed (given equal mode copies), and the full top-level suite of `.ci/run` passes on them. The later idle squash that lasts until each core's restart and the return of the pending-store queue to one comparator were reviewed on their own (R33 of `doc/design_review.rst`) |
| Changes made after the last review | reviewed, runs incomplete | Rows from R30 of `doc/design_review.rst` come from an independent review of the lockstep abort that lasts until the cores have been halted for three cycles (R22), the PC of core 0 in ERR_ADDR on a commit mismatch, the split of `srr_journal.sv` and `srr_apb_regs.sv` into modules, the per-bank closing bit and the fix of R29. It found one fault (R30): a report flagged while a context aborts was logged ahead of the rollback's own report, which the longer lockstep abort made more likely. The sequencer now logs in flag order, and `abort_log_first` passes. The other changes showed no failing case. Each split module was run beside the module it replaced on random stimulus with no output differing. The review ran `make unit-sequencer`, `make unit-regmap` and the top-level runs listed in the Runs section of `doc/design_review.rst`. It did not run `make top-test` as a whole, `make unit-journal`, `make campaign`, `make formal`, `make coverage`, `make mutants`, `make synth` or `make pnr`. The note of a closing tag rewritten before its repair, with the landing hold that goes with it, was reviewed on its own with `make unit-journal` and `tag_rewrite_close` and showed no failing case. Two later changes have had no review of their own: the fix of R30 (one held report slot in the sequencer) and the in-flight table that writes the picked request into its lowest free entry in every cycle The held B and R beats toward core 1, the lockstep size check of core 1's stores, the watermark clipped to the ring size and the ERR_COUNT event came later again. A review of them read their RTL and checkers against the specification and worked cases cycle by cycle, with no simulation. It found that a held beat could take a beat of port 1 with it, or take an owed response of a new request, across a mode change, and that the pause of `assert_mirror_delay` and `assert_mirror_responses` in `srr_lockstep_axi_checker` could last for the rest of a run. Both are fixed and tested in `make unit-coreside`, and the fix has had no review of its own. The drain wait for owed responses (R31) came last. Its own review worked its cases cycle by cycle and ran them on copies of the top-level bench, and found no RTL fault (see `doc/design_review.rst`) |
| Upsets in closing entries at the top level | limit | `close_window_lockstep` flips one or two word-address bits in the tag of the newest or the oldest closing entry in lockstep, one cycle after the VP while the entry is still unvalidated. `close_window_load_lockstep` and `close_window_load_split` flip one or two SRAM data bits of a closing entry in the VP cycle, and a load then reads that entry before it is validated. The program `t_close_window` stores pairs and triples of fresh words with a load behind each, and the tests force a VP behind every store. All three run with RETRY_LIMIT 0 and pass. A single upset is repaired or corrected and logged with no rollback, the load gets the stored word, and the program ends as the golden run. A double upset escalates with cause 7 or 6 and no AW after the flag. A case that is not reached fails its test. With memory writes taking 40 cycles, no lockstep closing entry was still unvalidated two cycles after the VP in a run of 479 VPs, because a store lands in the VP cycle when its bank is free. No lockstep test therefore flips a tag two cycles after the VP (`close_window_error` does so in split mode). The tests decide that a load read inside the window from the SRAM port and the validated bits of the block, read through `srr_upset_sites` |
| Validated and closing half of the tag error reduction | limit of the tag self-test | A tag self-test run writes open tags only, because a validated one would start a tag repair, and no epoch closes during a run. The closing gate of the open-error reduction and the repair request of each entry are therefore not exercised, and `make selftest-coverage` counts their faults as undetected (the reduction group is at 72.70%) |
| Split-mode commit outputs | limit | In split mode the block checks only the store fields of a commit record (pending-store check), and relies on the core's own parity input for the rest, as the requirements say. The behavioral core model therefore has a parity-protected commit stage: a record that carries an injected upset is presented with the core's parity error high in the same cycle, in both modes, and the campaign expects a rollback. A core without such protection would let a flip of the PC, next PC, instruction, destination register or its value go into the checkpoint unseen |
| Recovery time of errors flagged inside the block | measured from the discard | For journal ECC, tag check and pending-store errors the ports show no flag, so `make recovery` counts from the discard event, a cycle or two after the flag |
| Device load commit seen by the replay entry | limit | The entry takes the first load record of its context on the aligned stream after the answer as the device load's commit, which holds for an in-order core that retires every older instruction before it presents the load's AR (the behavioral core model does) |
| Device read order check of the memory model in split mode | limit | The memory model cannot tell which ring a write comes from, because every write carries ID 0. In split mode it gives a write to the context of the program window it falls in, and a write outside both windows to both contexts. A write of core 1 into core 0's window (after a switch to split mode in `drain_switch`) therefore counts for context 0 |
| Close window seen from the tag flops | limit | `landing_rollback` decides that a VP had closing stores still landing from the reference model's entries and the tag flops of the block (written and validated bits, read through `srr_upset_sites`), and the campaign classes an upset entry as closing from the VP event and those bits. Only the choice and the class of the case depend on them. Every expected value comes from the reference model and the memory model |
| Load lanes behind a write of undecided ring | limit | Every memory write carries ID 0. When both rings hold the same words, the reference model keeps every ring assignment of the outstanding writes that fits the beats so far, until a later beat or write decides. A load lane whose newest byte lies in an entry that only some of those assignments have freed is not checked, because the block may already read that byte from memory |
| Journal ownership with a wrapped ring (`make formal-journal_wrap`) | bounded proof short of a case | Only `journal_wrap` reaches a store that lands in a slot freed after its ring wrapped, at cycle 15 of 16, and only in split mode with core 1 silent and no loads. The full split environment and lockstep are proved to 13 cycles, where no ring has wrapped. For those the case is checked only by `srr_journal_owner_checker` and `a_one_open_per_word` in simulation, and the pointers by the unbounded `ring` proof |
| Drain proof depth (`make formal-drain_lockstep`, `make formal-drain_split`) | bounded proof | The proofs check 13 cycles in lockstep and 14 in split mode, which reaches the free of a burst in each. They reach a beat from a ring position past the end of the ring, because the rings start at any position, but not a slot used again after its free. abc pdr and k-induction did not close them (see "Proofs"). `make formal-sim` checks the same properties on random stimulus |
| Campaign after the last RTL changes | not run | `make campaign` ran on the RTL of commit 5a6331b, and has not been run on any RTL change after it. `campaign_ci` of `make test` runs on every commit |
| Report of a rollback dropped behind another context's held report | not tested | By the Error log section the log keeps only the first report in flag order, so a rollback of one context whose report comes while the other context's report is held logs nothing, even when it later escalates through its own SYSTEM record. No test places this case |
| Second of two tag rewrite notes | limit of the checker | `a_rewrite_reported` follows one landing over a failing closing tag at a time, so the report of a second note right behind the first is checked only by the journal testbench's own count |
| Gate-level checks | limit | `make gl-reset` and `make gl-program` have been run on the full-size netlist of `make synth` only. No layout netlist has been simulated. Both are zero-delay, so they say nothing about timing, and the Verilator run takes its cells from the Liberty functions rather than the PDK's Verilog models. One program run is made on the netlist, with no checker, cover point or upset |
| Layout (`make pnr`) | not met, not finished | `make pnr` lays the design out unit by unit at `JournalDepth=32` (see "Layout by unit"). Nine of its eleven units meet every check in their last layout, on the present RTL: `srr_mem_port`, `srr_core_port`, `srr_lockstep_axi`, `srr_sequencer`, `srr_reset_sync`, `srr_apb_regs`, `srr_checkpoint`, `srr_drain` and `srr_commit_if`. The journal has no routed result: detailed routing leaves over 60,000 Metal2 violations after its first iteration and had not converged in two hours, and its best figure is +0.12 ns after global routing on the present floorplan. `srr_forward` reaches -0.24 ns after detailed placement on a port-to-port path and has not been laid out to the end. `make pnr` therefore fails, and the block is not released. No `make pnr` of all units together has been run on the present design |
| Unit dies sized by utilization | weakness found in layout | A unit that is small for its interface gets a die too short for its pins: at 45% `srr_forward` could not place its 2,544 pins, and the first detailed routing iteration of `srr_sequencer` left 6,013 violations. `srr_sequencer`, `srr_lockstep_axi`, `srr_forward` and `srr_drain` now use 25%, at which the sequencer, `srr_lockstep_axi` and `srr_drain` route with no violation. Such units need a die sized by their pins, or grouping with the unit on the other side of the wide interface (the journal with forwarding and the drain engine would keep the 1,472-bit tag bus inside one layout, at about 39,000 cells) |
| Timing across unit boundaries | not checked | A unit layout times its ports against fixed budgets (30% of the period outside the unit, 20% and 10% for self-test ports). A path with logic on both sides of a boundary, such as an error report through the sequencer's error merge to `seq_journal_validate_o`, `seq_checkpoint_vp_o` or `seq_drain_stop_o`, is timed only in a layout of the whole design, which has not been run. Under its budget the worst of these has +0.327 ns in the final layout of `srr_sequencer`. Port-to-port paths of `srr_forward` have 40% of the period under their budgets, and the worst of them was -0.24 ns after detailed placement. The net from the reset synchronizer of `srr_top` to the reset inputs of the units lies outside every unit layout and is timed in no run. Each unit times its own reset input against the 30% input budget, and `make synth` leaves the synchronizer's paths out because the net is not yet buffered there |
| Journal unit test on other seeds | failing test, not run in CI | CI runs the journal testbench with seed 1 only. With seeds 2 to 9 it failed at depth 32 on seeds 2, 3, 6, 7, 8 and 9, and at depth 128 on seeds 3, 7 and 9. Seeds 2 and 8 stop only on the check that every pipeline situation was reached. At depth 32, seeds 3, 7 and 9 were traced to the testbench sequencer and ports acting within two cycles of a discard that the journal held back behind an epoch close (a VP on seed 3, a new store of the discarded context on seeds 7 and 9). The block cannot receive this, because the sequencer aborts the context for at least two cycles and its port answers the context itself until the restart (Recovery section). Seeds 3 and 7 stop on the same assertion in the same cycle at depth 128. The depth-128 failure of seed 9 and the space check that fails on seed 6 have not been traced |
| Core-side unit test on other seeds | failing test, not run in CI | CI runs the core-side testbench with seed 1 only. With seeds 2 and 4 its case "lockstep write left out by core 1" reports a commit mismatch that it does not expect, since the cases added for the answered flags shift the random schedule and that case sets its expectation one or two cycles after the skipped write. Seed 7 failed in another way before those cases were added. Neither failure has been analysed |
| Mutant script length | missed target | `scripts/mutants.py` is 289 lines against the aim of about 200. The rest is the fixed operator list, the unit shares, the waiver limit and the check of rows proved equivalent |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL (`srr.f`), the bound assertion checkers (`sva/srr_sva.f`) and the lint waivers |
| `dv/` | The top-level testbench (`tb/`), programs and the self-test pattern list (`tests/cases/`), unit testbenches (`unit/`), proofs (`formal/`), cover points (`coverage/`), the mutant table (`mutants/`), the stuck-at flow of the checkers (`fault/`) and the gate-level checks (`gl/`) |
| `model/` | Murphi models of the validate, drain and rollback protocol and of the insert and lookup pipeline |
| `doc/` | Specification, architecture and design review, in reStructuredText |
| `syn/` | OpenROAD-flow configuration, constraints, and the timing and per-unit report scripts |
| `sw/` | C register header |
| `scripts/` | Hsiao table generator, golden-state extraction, elaboration check, model runner, slow-code list of the top-level bench |
