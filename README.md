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

The specification is `doc/interface.rst`, the design description `doc/architecture.rst`, and the
review of the plan `doc/design_review.rst`.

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

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout-size build, and on the full-size build with the checkers; Verible format check. Waivers are in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design at both sizes and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | The unit testbenches under `dv/unit` and every run of `dv/tb/tests.list` on the top-level bench |
| `make mutants` | The 30 rows of `dv/mutants/mutants.tsv`, each applied to a copy and run against its unit test (see `dv/mutants/README.md`) |
| `make formal` | The SymbiYosys proofs of `dv/formal/srr_proofs.sby` listed under "Proofs" below, and the SVA of the four queue and ring proofs in Verilator on random stimulus |
| `make coverage` | Line and branch coverage of `rtl/*.sv` merged from the top-level runs, and the test plan's cover points (`dv/coverage/srr_cover_points.sv`); fails under 90% or on a cover point never hit. No line is excluded |
| `make perf` | Commit-rate loss at interval 256 in both modes with the stall cycles by cause, then the load latency of each source class |
| `make campaign` | The upset campaign: 20,000 single- and double-bit upsets in live journal, checkpoint and core state, each classed corrected, rolled back, escalated, masked or missed (outside CI; `campaign_ci` in the test list is a fixed-seed part of it) |
| `make recovery` | Worst recovery time, error flag to restart of the last core, over the run logs of `make top-test` and `make campaign` |
| `make model` | The two Murphi models in `model/` with rumur (outside CI) |
| `make selftest-coverage` | Yosys synthesis of the Hsiao decoders, the commit comparator, the AXI request compare, a journal tag checker and the tag error reduction, and kyupy stuck-at simulation of the self-test pattern list and the tag self-test steps (outside CI) |
| `make synth` | OpenROAD-flow synthesis of the full-size design for IHP SG13G2, with cell and flop counts per unit and slow-corner setup timing; fails on negative slack (outside CI). `SYNTH_DEPTH=32` synthesizes at the layout depth |
| `make pnr` | OpenROAD-flow layout of each unit at `JournalDepth=32`, then `syn/pnr_report.sh`, which fails on an unrouted net, a router DRC violation, negative setup or hold slack at either corner, or a missing report (outside CI) |

`.ci/run` passed on a clean clone with an empty `HOME`: lint and elaboration clean, the ten
unit testbenches passing, 54 of the 56 top-level runs passing and the other two listed as known
failures, the seven proofs passing, the coverage above its targets, and all 30 mutant rows killed.

### CI time

`time .ci/run` on a clean clone with an empty `HOME` took 18 minutes 17 seconds of wall time on 8
cores and 107 minutes of CPU time (103.5 user, 3.8 system). The machine was not idle: the upset
campaign and a layout ran beside it at a lower priority. On 2 cores that CPU time comes to at
least 54 minutes of wall time. A run on 2 cores has not been made.

The top-level bench build (about 20 CPU minutes, of which 3 in Verilator on one thread) and its
56 runs take most of the time. These changes made the same checks cheaper:

- The journal testbench runs its cycle body (`step`) in a process of its own. Verilator inlines
  every task into each of its callers, and the body reached the main `initial` block through
  dozens of nested calls, so the model came to 257 MB of C++ and took 21 CPU minutes to build. It
  is now 18 MB and takes 1.5 minutes, and with seed 1 it prints the same lines as before.
- The unit testbenches whose run takes a second or less are compiled with `-O0`, and the journal
  and forwarding testbenches with `-O1`, instead of Verilator's default `-Os`.
- The unit testbenches are built with `-fno-dfg`, and a mutant row builds its testbench with the
  unit's own flags. Verilator's DFG pass renumbers its temporaries after any change to the RTL,
  which changes every object. Without it a mutant build changes only a few files, and `ccache`
  serves the rest from the unit's own build. The 30 rows now take about 6 CPU minutes, where the
  six journal rows alone took more than 48.

kyupy 0.0.6 needs Python 3.12 or later, while the default `python3` here is 3.11, so
`make selftest-coverage` installs kyupy and numba from PyPI into a virtual environment under
`build/fault` made with `python3.13` (set `FAULT_PYTHON` to use another interpreter).

Spike is not served by any package registry here. QEMU's RV32 system emulator stands in for it:
`scripts/golden.py` runs each program on `qemu-system-riscv32` under gdb until its `halt` symbol
and writes the registers and the program's data region, which the testbench compares at the end
of every program run.

## Proofs

`make formal` runs one SymbiYosys task per proof, in parallel, and fails on a counterexample, an
undecided result or an error (`make formal-<task>` runs one). An unbounded proof uses abc pdr. A
bounded proof uses smtbmc and checks every cycle from reset up to its depth, so it says nothing
about behaviour that first appears later. The properties of the four queue and ring proofs also
run as concurrent assertions in `make formal-sim` on random stimulus, and those of the other three
are concurrent assertions in the bound checkers listed below.

| Task | Property | Design and size | Engine | Depth | CPU time | Result |
|---|---|---|---|---|---|---|
| `fifo` | Order, occupancy and no loss or duplication | `srr_core_port_fifo`, depth 4 | abc pdr | unbounded | 2 s | passes |
| `skid` | Order, hold and progress | `srr_mem_port_skid` | abc pdr | unbounded | 1 s | passes |
| `pending` | Order and the check of every store commit | `srr_commit_pending_queue`, depth 4 | abc pdr | unbounded | 31 s | passes |
| `ring` | Claim accounting and pointers | `srr_journal_ring`, 8 entries | abc pdr | unbounded | 60 s | passes |
| `journal` | At most one owner per word and ring: an open entry, or a store that has decided to allocate and is in the select, read, merge or write stage | `srr_journal` with its tags, ring, in-flight table and banks, 8 entries, two word addresses, both modes | smtbmc (boolector) | 12 cycles | 45 s | passes |
| `drain` | A memory write carries only validated bytes, each store at most once and with its newest bytes, an entry allocated after another drains after it, and a validated store has reached memory when its ring reads empty | `srr_journal` and `srr_drain`, 4 entries, two word addresses, both modes, a memory that answers B at any time with OKAY, SLVERR or DECERR | smtbmc (yices) | 16 cycles | 2 min 27 s | passes |
| `recovery` | The last core of a context restarts within 48 cycles of the error flag, taken as the cycle before the report reaches the sequencer, or of the latest error that restarts the restore | `srr_sequencer` and `srr_checkpoint` with its restore streamers | abc pdr | unbounded | 35 s | passes |

The CPU times were measured with `make formal-<task>` on a 2-core machine that ran other jobs.
`make -j1 formal`, all seven tasks and `formal-sim`, took 361 s of CPU time there.

The inputs are free, apart from what the specification promises of them:

- Ports reserve a store only with journal space, hold at most 4 stores, accept no store behind an
  open device store, and stay squashed from a discard until the journal has applied it (the real
  squash lasts until the restart). In lockstep core 1 is silent. A word is a device word or not
  for the whole trace, and so is the mode, because both change only with the journal empty.
- A VP needs every store of the context decided and no open decode, and never meets a discard.
- The drain proof marks two stores by a data byte of 1 and 2, the second in the ring of the
  first, with every other byte zero. Forwarding stays idle there, since the journal proof covers
  loads.
- Each core of the recovery proof halts at most two cycles after abort, at any time after halt,
  and runs again after its restart. No commit record or trap report of a core arrives while it
  is halted, which leaves out records still in the stagger line at the halt and so only removes
  escalations. START comes once, RESUME only when drained. Error reports and the journal and
  port status are free.

These parts are replaced by models in `dv/formal`, because the properties do not depend on them
and the full versions make the proofs too slow:

| Model | Replaces | Used in | Reason it is sound here |
|---|---|---|---|
| `srr_clock_gate_formal.sv` | `srr_clock_gate` | journal, drain | The latch form of the gate, which Yosys turns into an enable (`formalff -declockgate`). With enables from rising-edge logic it behaves as the falling-edge flop of the RTL gate |
| `srr_hsiao_enc_formal.sv`, `srr_hsiao_dec_formal.sv` | The Hsiao codecs | journal, drain | No upset is injected, so every word decodes clean. The codecs have their own unit test (`make unit-hsiao`) |
| `srr_journal_repair_formal.sv` | `srr_journal_repair` | journal, drain | A repair starts only from a tag check error, which needs an upset |
| `srr_ram_1p_formal.sv` | `srr_ram_1p` | journal | Every read returns any value. The drain proof keeps the RAM model, because it follows the data |
| `srr_checkpoint_file_formal.sv` | `srr_checkpoint_file` | recovery | Every read returns any code word and every flag any value, so the restore timing holds for any file contents, corrected and double errors included |

The bounded depths come from cover traces of the same harnesses, with cycle 0 in reset. In the
journal proof a store coalesces onto an in-flight store at cycle 6, a discard waits behind a
closing epoch at cycle 8, and a store coalesces into an open entry at cycle 9, so a depth of 12
reaches these meetings. An open entry beside a validated entry of the same word first appears at
cycle 12, and a ring that wraps onto freed slots later still, so the proof does not reach them.
In the drain proof the first marked byte reaches memory at cycle 15, so a depth of 16 checks
that write for validated and newest bytes. An SLVERR answer first follows at cycle 16, two
entries first drain in order at cycle 17, and a drained ring first reads empty later, so the
order, once and no-loss assertions are in the proof but are not reached at this depth. The
checkers below check them in simulation. A journal run to a depth of 14 had not finished its 13th
cycle after 4 minutes, and a drain run to a depth of 18 had not finished its 18th cycle after 28
minutes. abc pdr did not decide the journal proof within 6 minutes.

The recovery proof also passes with a bound of 27 cycles and fails with 26, so within its
environment no recovery takes more than 27 cycles from the flag to the last restart. `make
unit-sequencer` measures 25.

The same properties are concurrent assertions in these bound checkers, listed in
`rtl/sva/srr_sva.f` and in the file lists of the unit testbenches:

| Checker | Bound to | Assertions | Run by |
|---|---|---|---|
| `srr_journal_owner_checker` | `srr_journal` | No store that will allocate meets an open entry of its word and ring, or another such store. Together with `a_one_open_per_word` at the landing this is the ownership rule of the proof. Entries whose tag code fails are left out, since an upset open tag rolls back | `make unit-journal`, top-level runs |
| `srr_drain_order_checker` | `srr_drain` | Every W beat is the next validated entry of its ring (address and strobes equal to its tag, position below `start`), and a free returns only entries already sent | `make unit-drain`, top-level runs |
| `srr_recovery_checker` | `srr_sequencer_context` | The last core restarts within 48 cycles of the flag, counted as in the proof | `make unit-sequencer`, top-level runs |

## Measured results

| Figure | Target | Measured | Target met | Measured by |
|---|---|---|---|---|
| Commit-rate loss, lockstep, interval 256 | under 2% | 0.00% | yes | `make perf` |
| Commit-rate loss, split, interval 256 | under 2% | 0.00% (both cores) | yes | `make perf` |
| Load latency, AR to R handshake, journal sources only | none | 6 to 11 cycles by source class (table in `doc/interface.rst`) | | `make perf` |
| Drain rate, sequential addresses, 20-cycle write latency, 8 outstanding | none | 0.988 (lockstep), 0.995 (split) beats per cycle | | `make unit-drain` |
| Recovery, error flag to restart of the last core, top level | 48 cycles | 24 cycles, worst of 313 rollbacks in 24 top-level runs of `.ci/run` (`campaign_ci`, flag at cycle 123476 from the commit compare, restart at 123500), and 25 cycles, worst of 5,554 rollbacks in the 16 shards of `make campaign` (seed 10, counted from the discard) | yes | `make recovery` after `make top-test` or `make campaign` |
| Recovery, error flag at the last restore beat to restart | 48 cycles | 22 (lockstep), 20 (split) | yes | `make unit-sequencer` |
| Upsets corrected, rolled back or escalated | at least 99.9% of 20,000 | 100.000% of 20,000 counted upsets, all 16 shards run to their end: 7,826 corrected, 5,554 rolled back, 6,620 escalated, 0 masked, 0 missed, and 6,623 more upsets dead and not counted. 6 shards fail their own outcome checks on 8 upsets (see the known issues) | yes for the count and the share, no for the outcome checks | `make campaign` |
| Run time of the campaign, 16 shards of 1,250 injections | none | about 22 min wall on 8 cores, shared at its start with the end of a `.ci/run` | | `make campaign` |
| Stuck-at faults of the checkers detected by the self-test patterns | 95% | 97.28%, 185,294 of 190,466 (journal decoders 97.72%, checkpoint decoders 97.85%, commit comparator 99.16%, AXI request compare 96.99%, 128 tag checkers 98.89%, tag error reduction 72.52%, its 30 word-address cones 95.69%) | yes | `make selftest-coverage` |
| RTL line and branch coverage over the top-level runs | 90% each | 97.7% of lines (2,744 of 2,809), 96.3% of branches (1,929 of 2,003); the five cover points are hit 9 to 7,620 times | yes | `make coverage` |
| Mutants killed | 30, at most 2 waived | 30 of 30 killed, none waived, none proved equivalent | yes | `make mutants` |
| Cells, full size | about 55,000 (plan) | 134,398 | no | `make synth` |
| Flops, full size | about 16,500 (plan) | 22,333 | no | `make synth` |
| Worst setup slack, slow corner, before placement | 0 or more | +1.044 ns (tag repair decode to the tag check bits) | yes | `make synth` |

### Synthesis by unit

`make synth` keeps the module hierarchy (`SYNTH_HIERARCHICAL`) and `syn/synth_report.sh` adds
the local counts of every kept module to its unit by instance path. It fails if the units do not
sum to the design's totals, or on negative setup slack. Clock gates count as cells. The table
gives three `make synth` runs at full size: before and after the area changes listed below the
table (+1.949 ns and +1.979 ns of slack), and the design as it stands, which adds the self-test
multiplexers of both comparators, tag repair, the (42,35) tag code, the device replay entry, the
drain stop and the memory port's hold to the second run. The scrub verdict that holds off a VP
and the escalation stop are on paths with more slack than the worst one, which runs from the tag
repair's decode into the tag check bits.

| Unit | Cells before | Flops before | Cells after | Flops after | Cells now | Flops now | Clock gates now |
|---|---:|---:|---:|---:|---:|---:|---:|
| Journal tag array | 34,147 | 5,120 | 32,008 | 5,120 | 33,998 | 5,888 | 128 |
| Journal pipeline and banks | 13,611 | 1,392 | 13,407 | 1,392 | 17,872 | 1,521 | 0 |
| Load forwarding | 13,369 | 1,259 | 10,546 | 792 | 10,726 | 804 | 0 |
| Drain engine | 16,814 | 2,132 | 12,308 | 2,132 | 15,800 | 2,132 | 16 |
| Memory port | 1,101 | 407 | 1,101 | 407 | 1,250 | 417 | 0 |
| Core ports and lockstep mirror | 11,431 | 1,863 | 11,481 | 1,863 | 12,529 | 2,011 | 0 |
| Commit interface | 6,656 | 1,967 | 6,656 | 1,967 | 7,236 | 1,967 | 0 |
| Register checkpoint | 17,087 | 5,725 | 17,087 | 5,725 | 17,865 | 5,725 | 128 |
| Recovery sequencer | 5,052 | 273 | 4,676 | 273 | 5,371 | 275 | 0 |
| APB registers | 7,852 | 1,257 | 7,852 | 1,257 | 11,508 | 1,591 | 0 |
| Top and reset synchronizer | 3 | 2 | 3 | 2 | 243 | 2 | 0 |
| Total | 127,123 | 21,397 | 117,125 | 20,930 | 134,398 | 22,333 | 272 |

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
unit. Synthesis at `JournalDepth=32` gives 95,011 cells, and an earlier layout of the whole
design at that depth did not finish routing on 2 cores, so `make pnr` lays the design out one
unit at a time at `JournalDepth=32`. Every unit uses the same `syn/config.mk` and
`syn/constraint.sdc`. `SRR_UNIT` selects the module that is the top of a run and `PNR_UNITS`
lists the units of `make pnr`, which runs the flow to the end for each unit and then
`syn/pnr_report.sh`. You can run a single unit with `make -C syn pnr-<module> BUILD=<folder>`.

Cells and flops per unit at `JournalDepth=32` come from the hierarchical synthesis of the whole
design at that depth (the flow's `synth` step with `SRR_JOURNAL_DEPTH=32`, summed by
`syn/synth_report.sh`). `make synth SYNTH_DEPTH=32` runs the same step and adds the timing, which
was not run here.

| Unit | Module | Cells | Flops |
|---|---|---:|---:|
| Journal (tag array, pipeline and both banks) | `srr_journal` | 22,312 | 3,027 |
| Register checkpoint | `srr_checkpoint` | 17,901 | 5,725 |
| Core ports and lockstep mirror | 2 x `srr_core_port`, `srr_lockstep_axi` | 12,513 | 2,011 |
| APB registers | `srr_apb_regs` | 11,493 | 1,592 |
| Drain engine | `srr_drain` | 9,471 | 2,128 |
| Load forwarding | `srr_forward` | 7,250 | 800 |
| Commit interface | `srr_commit_if` | 7,028 | 1,967 |
| Recovery sequencer | `srr_sequencer` | 5,533 | 275 |
| Memory port | `srr_mem_port` | 1,267 | 417 |
| Top and reset synchronizer | `srr_top`, `srr_reset_sync` | 243 | 2 |
| Total | | 95,011 | 17,944 |

The journal unit holds both banks, and each bank is one RM_IHPSG13_1P_64x64_c2_bm_bist macro.
At a depth of 32 a bank has 16 rows, and `srr_ram_1p` uses the low 16 rows of the 64-word macro
(the upper address bits are 0). The BIST inputs are tied inactive and `A_DLY` is tied high. The
journal core is 1,260 by 1,360 um, wide enough for a 784 um macro and its 40 um halo. The macro
placer puts the macros at the top and bottom edges, so the journal's 2,739 pins are kept to the
left and right edges. Every other unit is sized by a core utilization of 45%. In every unit the
core is 20 um inside the die for the power ring.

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

The table gives the units that were laid out from this commit, each with
`make -C syn pnr-<module> NPROC=2` on a shared 8-core machine and then `syn/pnr_report.sh`. The
slack figures are the worst of the unit at each corner after the final report's extraction. Hold
is repaired with a margin of 0.2 ns (`HOLD_SLACK_MARGIN`).

| Unit | Cells | Area (um²) | Nets routed | Unrouted | Router DRC | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) | Met |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `srr_mem_port` | 2,400 | 48,227 | 2,586 | 0 | 0 | +2.876 | +0.380 | +3.486 | +0.172 | yes |

Cells include the hold buffers and any macros, and leave out fill cells. The other units did not
finish. What each reached is listed below and in the known issues.

- `srr_journal`, first floorplan (die 1,300 by 1,000 um, pins on every edge): after clock tree
  synthesis the worst setup slack was +0.01 ns and hold was repaired. Global routing then failed
  with congestion (GRT-0116, total overflow 4,047, of which 2,331 on Metal2). Of the 2,029
  congested regions, 2,026 lay between the upper macro and the top edge, and 2,015 held
  `journal_tags_o` nets. Pin access
  alone took 44 minutes on one thread in the global route step, and the detailed router repeats
  it.
- `srr_journal`, second floorplan (as in `syn/config.mk` now): @@JOURNAL2@@
- `srr_sequencer`: @@SEQUENCER@@
- `srr_lockstep_axi`: clock tree synthesis first stopped at the resizer's limit of 20% hold
  buffers, with 835 inserted. `syn/hold_buffers.tcl` raises the limit, and the unit has not been
  run again since.
- `srr_checkpoint`, `srr_drain`, `srr_forward`, `srr_core_port`, `srr_commit_if` and
  `srr_apb_regs` have not been laid out.

## Known issues

Each line names a failing test, a missed target or a feature not yet built, with its reason.
The failing top-level runs are also in `dv/tb/known_failures.list`, which `make test` reports
as KNOWN without failing.

| Item | Kind | Reason |
|---|---|---|
| Cells 134,398 and flops 22,333 against the plan's 55,000 and 16,500 (`make synth`) | missed budget | The plan counted flops and enable muxes but no per-entry logic. The units that stay far above it are explained under "Synthesis by unit" |
| Synthesis and timing of the latest changes | not run | `make synth` has not been run since the tag self-test, the close-window classing and the VP hold on an open tag error were added. The hold puts the 128 tag checks and their reduction in front of the VP decision of the same cycle, and the self-test adds a multiplexer and a check-bit XOR ahead of the tag flops. None of these paths has been timed |
| Fixes made after the last review | not reviewed | Rows R26 and R27 of `doc/design_review.rst` come from an independent review of the later fixes and of the close-window and open-tag changes. The fixes made after it have had no review of their own: the closing bit of the tag array taken from the pending validate alone (R27), the frees released after a failed tag repair, the parity inputs no longer masked during a rollback with ERR_ADDR 0 for a parity error, and the merge ranking of the two checkpoint files (R26) |
| `landing_rollback`, lockstep variants | failing test, case not reached | The test flags a parity error one cycle after a VP whose closing entries are not all written or validated one cycle after it, and checks that those stores survive the rollback and reach memory once. In split mode such VPs occur and both variants pass. In lockstep no VP of `t_landing` at interval 16 validated its closing entries late, so the lockstep variants fail as not reached |
| `parity_stuck` | failing test | With a core's parity input held high and RETRY_LIMIT 3, the block escalates after 6 flagged errors, 5 cycles after the first, in lockstep and in split mode, where the Retry limit section allows at most RETRY_LIMIT + 1. Errors flagged while the context aborts are not counted toward the limit. Counting them was tried, and it made a single tag upset of an open entry, which is reported in every cycle until the discard, escalate with cause 11 in `make campaign`. A rule that counts a held input and not a repeated report of one upset is not yet designed. ERR_ADDR is 0 for the logged error, as specified, and no write issues after the flag |
| Campaign outcome checks | failing campaign check | `make campaign` counts every upset, misses none and stops on no assertion, but 6 of its 16 shards fail their own outcome checks on 8 upsets, all in lockstep. Five register upsets and one double flip of an open entry's tag escalated with cause 11 where the campaign's count of rollbacks since the VP was below the retry limit, and two register upsets escalated with cause 1 instead of rolling back. None has been analysed. The parity inputs are no longer masked during a rollback, so a parity pulse that arrives while the restore runs restarts it and counts toward the limit, which may account for the cause 11 cases |
| Tag upsets in closing entries, lockstep | not covered at the top level | `close_window_error` places its tag upsets in split mode only, because no closing entry of `t_sources` in lockstep was still unvalidated in 40 VPs. Its ECC upsets are decoded only after the entry is validated, so an ECC error found by a load inside the close window has no top-level test. `make unit-journal` and `make unit-forward` place both |
| Closing tag error rewritten before its repair | weakness found by reasoning | A tag error in an entry of the closing epoch is repaired, but the repair takes one entry at a time. If it is still busy with another entry, or its last outcome still waits to be reported, when a store of the closing epoch lands in the flipped entry, the landing writes the fields and check bits again and the error ends with nothing logged. The data is then correct. It needs two upsets within a few cycles, and no test places them |
| `a_one_open_match` of the forwarding checker | weakness found by reasoning | The specification allows two open entries of one word for the cycles between a store that lands beside a flipped open tag of its word and the rollback (`tag_open_land`). A load looked up in those cycles would meet this assertion, which forbids two open matches. No run has reached it |
| ERR_ADDR of a commit mismatch | disagreement found by reasoning | The Error log section gives 0 where no address applies. A commit mismatch logs the PC of the record, which no test checks |
| Validated and closing half of the tag error reduction | limit of the tag self-test | A tag self-test run writes open tags only, because a validated one would start a tag repair, and no epoch closes during a run. The closing gate of the open-error reduction and the repair request of each entry are therefore not exercised, and `make selftest-coverage` counts their faults as undetected (the reduction group is at 72.52%) |
| Tag fault model restates the reduction | weakness found by reasoning | `dv/fault/srr_fault_tag_checks.sv` restates the per-bank reduction of `srr_journal_tags.sv`, which has no module of its own. Nothing checks that the two stay equal, so a change to the reduction must be made in both files |
| Split-mode commit outputs | limit | In split mode the block checks only the store fields of a commit record (pending-store check), and relies on the core's own parity input for the rest, as the requirements say. The behavioral core model therefore has a parity-protected commit stage: a record that carries an injected upset is presented with the core's parity error high in the same cycle, in both modes, and the campaign expects a rollback. A core without such protection would let a flip of the PC, next PC, instruction, destination register or its value go into the checkpoint unseen |
| Recovery time of errors flagged inside the block | measured from the discard | For journal ECC, tag check and pending-store errors the ports show no flag, so `make recovery` counts from the discard event, a cycle or two after the flag |
| Device load commit seen by the replay entry | limit | The entry takes the first load record of its context on the aligned stream after the answer as the device load's commit, which holds for an in-order core that retires every older instruction before it presents the load's AR (the behavioral core model does) |
| Device read order check of the memory model in split mode | limit | The memory model cannot tell which ring a write comes from, because every write carries ID 0. In split mode it gives a write to the context of the program window it falls in, and a write outside both windows to both contexts. A write of core 1 into core 0's window (after a switch to split mode in `drain_switch`) therefore counts for context 0 |
| Close window seen from the tag flops | limit | `landing_rollback` decides that a VP had closing stores still landing from the reference model's entries and the tag flops of the block (written and validated bits, read through `srr_upset_sites`), and the campaign classes an upset entry as closing from the VP event and those bits. Only the choice and the class of the case depend on them. Every expected value comes from the reference model and the memory model |
| Load lanes behind a write of undecided ring | limit | Every memory write carries ID 0. When both rings hold the same words, the reference model keeps every ring assignment of the outstanding writes that fits the beats so far, until a later beat or write decides. A load lane whose newest byte lies in an entry that only some of those assignments have freed is not checked, because the block may already read that byte from memory |
| Journal ownership beyond 12 cycles (`make formal-journal`) | bounded proof | The bounded proof does not reach an open entry beside a validated entry of the same word (first at cycle 12) or a ring that wraps onto freed slots. Those cases rest on `srr_journal_owner_checker` and `a_one_open_per_word` in simulation |
| Drain order and no loss (`make formal-drain`) | bounded proof short of the property | At a depth of 16 cycles the proof reaches one drained write and checks that it carries validated, newest bytes. SLVERR, a second write, two entries drained in order and a ring drained empty appear at cycle 16 or later, so `drain_ring_order`, `drain_*_once` and `drain_*_not_lost` are in the proof but unreached, and rest on `srr_drain_order_checker` in simulation |
| `recovery_bound` of `srr_sequencer_checker` | weakness found by reasoning | It counts from the cycle after the report reaches the sequencer and allows 48 cycles from there, two more than the specification allows from the flag. `srr_recovery_checker` and the `recovery` proof apply the bound from the flag |
| Layout (`make pnr`) | not met, not finished | `make pnr` lays the design out unit by unit at `JournalDepth=32` (see "Layout by unit"). Only `srr_mem_port` has been laid out to the end, and it meets every check. The journal's first floorplan failed global routing with congestion at its tag output pins, and its second floorplan had not reached detailed routing at the end of this work. `srr_sequencer` was still in detailed routing. The other units have not been run. On the shared machine pin access of the journal took 44 minutes on one thread, and the detailed router repeats it |
| Unit dies sized by utilization | weakness found in layout | A unit that is small for its interface gets a die too short for its pins: `srr_sequencer` places 1,410 pins in 1,882 slots and `srr_lockstep_axi` 1,472 in 1,788, and the sequencer's first detailed routing iteration left 6,013 violations. Such units need a die sized by their pins, or grouping with the unit on the other side of the wide interface (the journal with forwarding and the drain engine would keep the 1,472-bit tag bus inside one layout, at about 39,000 cells) |
| Timing across unit boundaries | not checked | A unit layout times its ports against fixed budgets (30% of the period outside the unit, 20% and 10% for self-test ports). A path with logic on both sides of a boundary, such as `cfg_i` through the sequencer's error merge to `seq_checkpoint_vp_o`, is timed only in a layout of the whole design, which has not been run. Under its budget that path was -1.03 ns after global routing of `srr_sequencer` |
| Journal unit test at the layout depth | not run in CI | `make test` builds the journal testbench at `JournalDepth=128` only. The layout depth of 32 is linted and elaborated in CI but simulated only with `make unit-journal DEPTHS="128 32"` |
| CI time on 2 cores | not measured | `.ci/run` took 18 min 17 s of wall time on 8 cores and 107 minutes of CPU time (`time .ci/run`). On 2 cores that is at least 54 minutes, close to the one-hour aim, and no run on 2 cores has been made. The top-level bench build and its runs take most of it |
| Mutant script length | missed target | `scripts/mutants.py` is 289 lines against the aim of about 200. The rest is the fixed operator list, the unit shares, the waiver limit and the check of rows proved equivalent |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL (`srr.f`), the bound assertion checkers (`sva/srr_sva.f`) and the lint waivers |
| `dv/` | The top-level testbench (`tb/`), programs and the self-test pattern list (`tests/cases/`), unit testbenches (`unit/`), proofs (`formal/`), cover points (`coverage/`), the mutant table (`mutants/`) and the stuck-at flow of the checkers (`fault/`) |
| `model/` | Murphi models of the validate, drain and rollback protocol and of the insert and lookup pipeline |
| `doc/` | Specification, architecture and design review, in reStructuredText |
| `syn/` | OpenROAD-flow configuration, constraints, and the timing and per-unit report scripts |
| `sw/` | C register header |
| `scripts/` | Hsiao table generator, golden-state extraction, elaboration check, model runner |
