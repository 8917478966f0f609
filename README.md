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
  read-merge, flash validate and discard, tag parity and a pointer cross-check.
- Load forwarding with per-byte priority over in-flight stores, the open epoch, the newest
  validated entry and memory.
- Drain engine with INCR bursts of up to four words, eight writes outstanding, correction on
  read-out and containment on an uncorrectable word.
- Register checkpoint with a coalesced log, a one-cycle merge at each validation point, a scrubber
  and a restore streamer that sends two registers per cycle.
- Recovery sequencer with the validation-point triggers (interval 16 to 1,024, watermark, device
  load, trap or SYSTEM instruction, drain request, software force) and the 8-cycle deferral hold.
- APB4 register block with a C header (`sw/srr_regs.h`).

The specification is `doc/interface.rst`, the design description `doc/architecture.rst`, and the
review of the plan `doc/design_review.rst`.

## Running it

The tools are Verilator 5.052, slang, Yosys with read_slang, Verible, and from Debian
`gcc-riscv64-unknown-elf`, `qemu-system-misc`, `gdb-multiarch` and `rumur`. `.ci/run` installs
the Debian packages and runs the test command:

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the layout-size build, with and without the checkers; Verible format check. Waivers are in `rtl/lint/waivers.vlt`, each with its reason |
| `make elab` | Yosys reads the whole design at both sizes and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | The unit testbenches under `dv/unit` and every run of `dv/tb/tests.list` on the top-level bench |
| `make perf` | Commit-rate loss at interval 256 in both modes |
| `make model` | The two Murphi models in `model/` with rumur (outside CI) |
| `make selftest-coverage` | Yosys synthesis of the Hsiao decoders and the commit comparator, and kyupy stuck-at simulation of the self-test pattern list (outside CI, about 6 minutes) |
| `make synth` | OpenROAD-flow synthesis of the full-size design for IHP SG13G2, with cell and flop counts in total and per unit and slow-corner setup timing (outside CI) |

On a clean clone `make lint elab test` passes: lint and elaboration are clean, the unit
testbenches pass, and every top-level run passes except the known failures listed below. All four programs match the golden state in lockstep and in split mode.
On a loaded 8-core machine the whole command took about 30 minutes, most of it the Verilator
builds.

kyupy 0.0.6 needs Python 3.12 or later, while the default `python3` here is 3.11, so
`make selftest-coverage` installs kyupy and numba from PyPI into a virtual environment under
`build/fault` made with `python3.13` (set `FAULT_PYTHON` to use another interpreter).

Spike is not served by any package registry here. QEMU's RV32 system emulator stands in for it:
`scripts/golden.py` runs each program on `qemu-system-riscv32` under gdb until its `halt` symbol
and writes the registers and the program's data region, which the testbench compares at the end
of every program run.

## Measured results

| Figure | Target | Measured | Target met | Measured by |
|---|---|---|---|---|
| Commit-rate loss, lockstep, interval 256 | under 2% | 0.74% | yes | `make perf` |
| Commit-rate loss, split, interval 256 | under 2% | 3.27% | no | `make perf` |
| Drain rate, sequential addresses, 20-cycle write latency, 8 outstanding | none | 0.988 (lockstep), 0.995 (split) beats per cycle | | `make unit-drain` |
| Recovery, error flag to restart | 48 cycles | 25 cycles (sequencer unit bench) | yes, at unit level | `make unit-sequencer` |
| Stuck-at faults of the checkers detected by the self-test patterns | 95% | 97.62% (journal decoders 97.69%, checkpoint decoders 96.50%, comparator 99.37%) | yes | `make selftest-coverage` |
| Cells, full size | about 55,000 (plan) | 126,295 | no | `make synth` |
| Flops, full size | about 16,500 (plan) | 21,222 | no | `make synth` |
| Worst setup slack, slow corner, before placement | 0 or more | +1.98 ns | yes | `make synth` |

### Synthesis by unit

`make synth` keeps the module hierarchy (`SYNTH_HIERARCHICAL`) and `syn/synth_report.sh` adds
the local counts of every kept module to its unit by instance path. It fails if the units do not
sum to the design's totals. Clock gates count as cells. The columns below are two `make synth`
runs at full size, before and after the area changes listed after the table, and each run also
gave the slack in the table above (+1.949 ns before, +1.979 ns after). Both runs were taken
before the self-test multiplexers at the decoders were merged. A third `make synth` run of the
merged design gave 126,295 cells, 21,222 flops and +1.983 ns, with the drain engine at 16,878
cells, the APB registers at 11,203 and the journal pipeline at 14,296, and the measured results
above give its figures.

| Unit | Cells before | Flops before | Cells after | Flops after | Clock gates after |
|---|---:|---:|---:|---:|---:|
| Journal tag array | 34,147 | 5,120 | 32,008 | 5,120 | 128 |
| Journal pipeline and banks | 13,611 | 1,392 | 13,407 | 1,392 | 0 |
| Load forwarding | 13,369 | 1,259 | 10,546 | 792 | 0 |
| Drain engine | 16,814 | 2,132 | 12,308 | 2,132 | 16 |
| Memory port | 1,101 | 407 | 1,101 | 407 | 0 |
| Core ports and lockstep mirror | 11,431 | 1,863 | 11,481 | 1,863 | 0 |
| Commit interface | 6,656 | 1,967 | 6,656 | 1,967 | 0 |
| Register checkpoint | 17,087 | 5,725 | 17,087 | 5,725 | 128 |
| Recovery sequencer | 5,052 | 273 | 4,676 | 273 | 0 |
| APB registers | 7,852 | 1,257 | 7,852 | 1,257 | 0 |
| Top and reset synchronizer | 3 | 2 | 3 | 2 | 0 |
| Total | 127,123 | 21,397 | 117,125 | 20,930 | 272 |

These changes removed logic that carried no function. No feature or check was dropped.

- The tag array decodes each ring's head, start and tail into position ranges once per ring,
  instead of comparing every slot's position with the pointers, for both the state cross-check
  and the entries freed by the drain. The address of a tag parity error is reduced once per bank
  and then given to the ring that owns the bank. The parity of every written entry is still
  checked in every cycle.
- The journal's match stage selects the open entry of a load's word for its stores anyway, so it
  hands that slot and mask to forwarding with the load, and forwarding no longer selects it again.
- A load that waits for an older validated entry no longer keeps a 128-bit vector of slots to
  watch. It counts down the entries that were validated at its lookup, since they drain in ring
  order. This removes 512 flops and can make such a load wait a little longer.
- The drain's beat buffers are written through `srr_clock_gate` instead of an enable mux per bit,
  and the split-mode lane no longer has a write path from the other bank, which it never reads.

The units that stay far above the plan do so for these reasons:

- Journal tag array: every entry carries a 30-bit comparator for the two-stage match and a
  35-bit parity tree that the specification requires in every cycle, which with the flag updates
  come to about 200 cells per entry on top of its 40 flops, while the plan counted the flops
  alone.
- Register checkpoint: the 4,992 slot flops are as planned, and two 32-to-1 word reads per file
  for the two-register restore beats add the rest.
- Drain engine: each bank has a (75,67) decoder and a 64-to-1 tag read for burst planning, and
  each lane an 8-beat buffer of 67 bits.
- Load forwarding and the journal pipeline: the per-entry classification of the match vector, the
  slot encoders and the bank read paths are needed for the 128-entry lookup.
- Core ports, commit interface and APB registers: these were not reworked here, and their
  queues, stagger lines and 23 saturating counters are mostly flops with enable muxes.

The full-size design is past 40,000 cells, so a layout runs at a reduced journal depth
(`JournalDepth=32`) from the same config and SDC (`make pnr`). No layout has been run yet.

## Known issues

Each line names a failing test, a missed target or a feature not yet built, with its reason.
The failing top-level runs are also in `dv/tb/known_failures.list`, which `make test` reports
as KNOWN without failing.

| Item | Kind | Reason |
|---|---|---|
| Split-mode commit-rate loss 3.27% against the 2% target (`make perf`) | missed target | In the split run the counters show 1,679 VPs by the watermark against 2 by the interval and no journal-full stall cycle; where the lost cycles go has not been analysed yet |
| Cells 126,295 and flops 21,222 against the plan's 55,000 and 16,500 (`make synth`) | missed budget | The plan counted flops and enable muxes but no per-entry logic. The units that stay far above it are explained under "Synthesis by unit" |
| Lockstep AXI request compare | not in self-test | The self-test drives the commit comparator only; the AXI request compare of `srr_lockstep_axi` has no self-test input and is not in the stuck-at figure |
| `system_escalation` | failing test | An error flagged right after a trap or SYSTEM commit is rolled back instead of escalated (rule b of the specification) |
| `device_once` | failing test | The device replay buffer is not built, so a device load is read again after a rollback |
| `reset_traffic` | failing test | A request in the first cycle after reset, while the cores are halted, takes a journal entry, and core 1 still gets core 0's mirrored answers |
| Device store as a VP trigger, and normal stores held while the context has an open device entry | not built | In the specification and checked by `model/srr_protocol.m`; the RTL still lets a later store coalesce ahead of an earlier device write |
| A second device store to an address with an open device entry held at AWREADY | not built | In the specification; no test yet |
| Tag repair of validated entries | not built | A tag parity error in a validated entry is reported but not repaired |
| Upset campaign (`make campaign`), core upset injection driver | not built | The core model has the injection hooks; the random test injects parity errors and rollbacks only |
| Recovery bound at the top level | partly measured | The reference model checks the 48-cycle bound on every rollback of the passing runs; no make target reports the maximum yet |
| Coverage, formal and mutant targets | not built | The 30 mutant rows are drawn and committed in `dv/mutants/mutants.tsv`, but their runs are not finished and no mutant target is in CI yet; coverage and SymbiYosys proofs are not started |
| Layout (`make pnr`) | not run | The reduced-depth layout has not been run; the power grid for the SRAM macros is not configured |
| `model/srr_pipeline.m` run time | limit | It explores about 2.5 million states; on a loaded 8-core machine it took 518 s, past the five-minute limit, and on an idle one it has not been timed |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL (`srr.f`), the bound assertion checkers (`sva/srr_sva.f`) and the lint waivers |
| `dv/` | The top-level testbench (`tb/`), programs (`tests/cases/`) and unit testbenches (`unit/`) |
| `model/` | Murphi models of the validate, drain and rollback protocol and of the insert and lookup pipeline |
| `doc/` | Specification, architecture and design review, in reStructuredText |
| `syn/` | OpenROAD-flow configuration, constraints, and the timing and per-unit report scripts |
| `sw/` | C register header |
| `scripts/` | Hsiao table generator, golden-state extraction, elaboration check, model runner |
