Sioule-RRU design review
========================

The architecture plan was checked by a review of the plan before design work began. Each finding
R1 to R14 below names a case that broke the plan, its severity, the change made to the plan or the
reason for none, and the test or run that covers it. Cases S1 to S5 come from a second review of
the plan. Where the RTL does not have the fix yet, the row says so.

Test names refer to runs of ``dv/tb/tests.list`` (``make top-test``), unit testbenches under
``dv/unit`` (``make unit-<name>``), the Murphi models in ``model/`` (``make model``) and the other
make targets. The results quoted are those of the runs listed under `Runs`_.

Findings
--------

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 27 8 31 28

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - Two partial stores to one word one cycle apart: the second reads the SRAM row before the
       first one's merged word lands and loses its bytes, or decodes a false ECC error. A load
       right behind a store of the same word misses it and returns the old memory word.
     - High
     - In-flight store table (4 entries) holds each store from intake until its SRAM write
       lands. Stores coalesce onto the newest in-flight store of the word, loads take its bytes,
       and a VP waits until the context has none left (``srr_journal_inflight.sv``).
     - ``store_merge`` (byte and halfword stores in consecutive cycles with loads right behind
       them, both modes, interval 16 and 256) passes. ``make unit-journal`` passes.
       ``model/srr_pipeline.m``.
   * - R2
     - At one instruction per cycle most VP cycles carry a commit. Flipping before that cycle's
       register write keeps a stale checkpoint value, flipping after it puts a value one
       instruction ahead of the restart PC into the checkpoint.
     - High
     - The VP-cycle commit belongs to the closing epoch. The flip covers words dirty or written
       in that cycle, the dirty clear wins over the set, and its next PC becomes the restart PC
       (``srr_checkpoint_file.sv``).
     - ``make unit-checkpoint`` (``test_vp_cycle_write``) passes.
       ``model/srr_protocol.m`` rule "validate with a register commit in the same cycle" passes,
       and the model fails when the write is applied after the flip.
   * - R3
     - A descriptor store to memory and then a doorbell store to a device drain on one AXI ID.
       AXI orders same-ID writes only per slave, so the device can start before the descriptor
       has landed.
     - Medium
     - A device write issues only with no write outstanding, and the next write waits for its B
       (``srr_drain.sv``). A device load is released only after a VP, with the context's journal
       empty and no write outstanding (``srr_sequencer_context.sv``).
     - ``make unit-drain`` (random tests with 5% device entries, checker assertion on issue
       while a device write is outstanding) passes. In ``device_once`` the reference model checks
       both rules and finds no error (the test fails on R8). ``model/srr_protocol.m``.
   * - R4
     - Two writes to a UART transmit register in one epoch need two open entries for one
       address, which breaks the one-open-entry rule.
     - Medium
     - The specification now holds all later stores behind an open device entry until the VP (see
       S1). Not built yet: the RTL allocates a second open entry, which the assertion
       ``a_one_open_per_word`` flags.
     - Not covered yet. A directed top-level test with two device stores to one word in one
       epoch will cover it.
   * - R5
     - Two cores at one store in four ask 0.5 words per cycle in split mode. Single-beat writes
       at 8 outstanding and 20-cycle latency drain at most 8/21 = 0.38 words per cycle, a loss
       near 24%.
     - High
     - The drain packs up to 4 sequential normal entries of one ring in one 4 KiB page into an
       INCR burst (``srr_drain_lane.sv``). The target is measured in both modes.
     - ``make unit-drain``: 0.988 beats per cycle in lockstep and 0.995 in split mode, checked
       against 0.9. ``make perf``: loss 0.74% in lockstep, but 3.08% in split mode, where the
       watermark triggers most VPs. The split target is not met yet.
   * - R6
     - An upset in core 0's load address makes it read A' while core 1 asks for A. Core 1
       receives core 0's data, both commit the same wrong value, and nothing mismatches. A
       diverged core 1 can also hold an ARVALID that the mirror does not answer, so it does
       not halt.
     - High
     - Core 1's AXI requests are compared with core 0's, delayed two cycles. A device read waits
       until core 1's request has compared equal. During a rollback core 1 is answered by port 1
       once the mirror has paid what it owed (``srr_lockstep_axi.sv``).
     - ``make unit-coreside`` (lockstep read address mismatch detected, core 1 served by port 1
       during rollbacks) passes. ``device_once`` in lockstep.
   * - R7
     - A store presented after the error flag but accepted after the discard lands in the new
       epoch. Commit records in the stagger line set dirty bits after the discard. A core holding
       AWVALID against a full journal does not acknowledge the halt.
     - High
     - From the registered error until restart the ports accept and answer all requests with no
       side effect, the commit records of the context are masked, stagger line included, and the
       journal drops the context's stores in its pipeline and in-flight table.
     - ``make unit-coreside`` (rollbacks under traffic) passes. ``random`` injects parity and
       commit upsets while programs run, and the reference model checks that no discarded store
       reaches memory. Its split round passes (138 upsets, 138 rollbacks). Its lockstep round at
       interval 16 ends in an escalation, which the reference model predicts and the test does
       not expect, so the test fails on its watchdog. This is not analysed yet.
   * - R8
     - A device read outstanding at a rollback is done twice: its response is dropped, the
       replay buffer stays empty, and the re-executed load reads the device again. A VP after the
       read is issued but before the load commits releases the buffer too early.
     - High
     - The specification keeps the response in a replay entry allocated at issue and releases
       it at the first VP after the load's commit. Not built yet: there is no replay entry, and a
       rollback drops the device response like any other.
     - ``device_once`` fails now: 48 side effects where 40 are expected, and the SEQUENCE reads
       sum to 293 instead of 210.
   * - R9
     - After ``csrrw sp, mscratch, sp`` an error wins over the VP. sp is restored and mscratch is
       not, so the re-executed instruction loses the old sp. A re-executed trap clears MPIE the
       same way.
     - High
     - An error flagged after a trap or SYSTEM commit and before its VP escalates (cause 12), and
       the core is halted right after such a commit when the VP cannot be taken in its cycle
       (``srr_sequencer_context.sv``).
     - ``make unit-sequencer`` (``test_system_window``) passes. ``system_escalation`` passes.
       It relies on the commit interface taking a parity input one cycle ahead of its record,
       so that a parity error in the cycle of the CSR commit blocks the VP of that cycle.
   * - R10
     - A validated, issued entry with a tag upset waits for its repair. Its B frees it, a held
       store reallocates it, and the repair writes the old address over the new entry's tag.
     - Medium
     - An entry is not freed or discarded while its repair is pending. Not built yet: there is no
       tag repair. A tag parity error in a validated entry is reported as corrected until the
       entry drains, and the drain writes the address its decoder corrected.
     - ``make unit-drain`` (``test_tag_upset``) covers the drain side. The repair will be
       covered by the journal unit test once it is built.
   * - R11
     - Core 1's parity error during its delayed restore restarts everything after core 0 already
       runs (51 cycles). A core holding AWVALID against a full journal does not acknowledge a
       halt. A divide in flight delays the instruction boundary by about 33 cycles (55 in all).
     - High
     - A rollback aborts the cores (acknowledge within 2 cycles), the ports answer all requests
       during recovery, both cores get the beats in the same cycles with core 1's restart two
       cycles later, and an error during a restore restarts the stream without a new abort.
     - ``restore_error`` passes (23 beats before the restart, 32 cycles from the first abort).
       ``make unit-sequencer`` (``test_rollback``, ``test_restore_restart``) passes. The
       reference model checks 48 cycles on each recovery of the top-level runs, counted from
       the abort, which comes 2 cycles after detection (worst 23 cycles).
   * - R12
     - Counting all features of the plan gives about 16,500 flops, and sg13g2 has no enable
       flop, so the design comes to about 65,000 cells, past the 40,000 at which a reduced-size
       layout is allowed.
     - Medium
     - Wide word registers (tag fields, checkpoint slots, drain beat buffers) are written through
       ``srr_clock_gate``. The full-size design is synthesized and timed, and the layout runs at
       a journal depth of 32 from the same config.
     - ``make synth``: 117,125 cells, 20,930 flops, 272 clock gates and the two macros, with a
       table per unit. The cell count is far above the plan's figure, mostly per-entry compare
       and parity logic of the tag array, and stands in the README's known issues.
       ``make pnr`` has not been run.
   * - R13
     - One program run per injection at about 30,000 cycles is 6×10^8 cycles for 20,000 upsets,
       about 25 minutes on a 2-core machine with assertions and the model on.
     - Medium
     - Runs carry about one injection per epoch, each classified by the reference model within a
       bound, and the full campaign is a separate make target with a fixed-seed part in CI.
     - Not covered yet: the campaign target does not exist. ``random`` injects upsets while
       programs run and checks one rollback per upset.
   * - R14
     - The open entry and the newest validated entry of a load share a bank half the time in
       lockstep and always in split mode, which the stage count left out.
     - Medium
     - A load that needs two reads of one bank takes one cycle more (``srr_forward_bank.sv``).
       The interface specification states it in the load latency.
     - ``make unit-forward`` passes (6 cycles from lookup to answer against 5).
       ``load_sources`` passes: such loads occur in both modes and take 10 cycles from AR
       handshake to R, against 9 for two entries in different banks in lockstep.
   * - S1
     - Coalescing moves a later memory store ahead of an earlier device store: B=1, doorbell D1,
       then B=2 coalesces into the first entry, and the device sees B=2 when D1 lands.
     - High
     - Specification: an accepted device store is a VP trigger, and later stores of the context
       are held while it has an open device entry. Not built yet: the RTL has neither the
       trigger nor the hold.
     - ``model/srr_protocol.m`` checks that a device write sees memory as program order had it,
       and fails when the hold is removed. No RTL test yet.
   * - S2
     - A CSR instruction retired while the abort takes effect is executed twice, because commit
       records are ignored from the error on, so the SYSTEM escalation rule misses it.
     - High
     - Records presented until the core is halted, and those in the stagger line, count for the
       trap window. Built: the commit interface reports trap and SYSTEM retirements before
       squash and stagger, and the sequencer escalates on one while the abort is under way
       (``srr_commit_if.sv``, ``srr_sequencer.sv``, ``srr_sequencer_context.sv``).
     - ``make unit-sequencer`` passes its tests of a SYSTEM record retired during the abort and
       of one in the stagger line. No top-level test yet.
   * - S3
     - Reads accepted before a rollback do not get their AXI response, so the core still waits
       for them after its restart.
     - High
     - The port answers each accepted request before the restart, and the core accepts and
       drops owed responses. Built: waiting loads turn into zero answers, B is queued at
       acceptance, and the mirror pays core 1 what it is owed (``srr_core_port.sv``,
       ``srr_lockstep_axi.sv``).
     - ``make unit-coreside`` (no response owed after a squash) passes. The reference
       model and the core model check for responses owed at each restart, and
       ``restore_error`` passes them.
   * - S4
     - Back-to-back device loads collide in the single replay entry.
     - High
     - Specification: the entry is marked consumed when it answers, and a new device load waits
       for the VP that releases it. Not built yet, since the replay entry is not built (R8).
     - Not covered yet. A top-level test with two device loads in one epoch and a rollback will
       cover it.
   * - S5
     - A store that commits before its AXI acceptance can be lost. A VP between the two puts the
       commit in the closing epoch and the store in the next one, and a rollback of the next
       epoch then discards the store without executing it again.
     - High
     - A store commits only after its AW/W handshake (a rule on the core, which the core model
       meets), and a store commit with no pending-store entry is an error that blocks the VP.
       Built: the error is raised (``srr_commit_pending_queue.sv``), and the queue does not read
       empty in the cycle of the failing commit, so no VP is taken in that cycle
       (``srr_commit_if.sv``).
     - ``make unit-coreside`` passes. It detects a store commit with no AXI store and checks that
       the queue never reads empty in the cycle of a failing store check.

Runs
----

The results in the table come from these runs.

.. list-table:: Runs behind the table
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Result
   * - ``make model``
     - ``srr_protocol`` passes (684,480 states). The earlier ``srr_pipeline`` reported a
       counterexample after 2,715,674 states: a load chose its lane sources again after a VP, and
       read memory before an older validated entry had drained. The present version keeps the
       sources chosen at select, as forwarding does, and passes through 2,531,320 states. On a
       shared 8-core machine it took 535 seconds, past the 300-second limit, so ``make model``
       counted it as failed there.
   * - ``make unit-drain``
     - Pass, 26 tests. Sequential bursts at 20-cycle latency and 8 outstanding: 0.988 beats per
       cycle in lockstep, 0.995 in split mode.
   * - ``make unit-forward``
     - Pass. Shortest lookup to answer: 2 cycles for in-flight bytes only, 5 for one read or two
       reads in different banks, 6 for two reads in one bank, 4 for memory answering in 2.
   * - ``make unit-journal``
     - Pass at depth 128, with 372 in-flight bypasses, 145 waits for a merge and 1,101 cycles
       with a full in-flight table. Pass at depth 32.
   * - ``make unit-checkpoint``, ``make unit-sequencer``, ``make unit-coreside``,
       ``make unit-hsiao``
     - Pass
   * - ``make top-test``
     - 17 of 21 runs pass. Three fail as listed in ``dv/tb/known_failures.list``:
       ``registers`` (the self-test result slots read 0), ``device_once`` (R8) and
       ``reset_traffic`` (requests presented after a reset enter the journal, and core 1
       receives core 0's response IDs). ``random`` fails as described in R7. The reference
       model measured at most 23 cycles from abort to the last restart.
   * - ``make perf``
     - Lockstep loss 0.74%, within the 2% target. Split mode loss 3.08% on each core, which
       fails the target. Split mode took 3,909 watermark VPs and 2 interval VPs, with no
       journal-full stall and a peak occupancy of 118.
   * - ``make synth``
     - 127,355 cells, 21,397 flops, 256 clock gates and 2 RAM macros at full size. Worst setup
       slack +1.95 ns at the slow corner before placement.

``make pnr`` has not been run for this table.
