Sioule-RRU design review
========================

The architecture plan was checked by a review of the plan before design work began. Each finding
R1 to R14 below names a case that broke the plan, its severity, the change made to the plan or the
reason for none, and the test or run that covers it. Cases S1 to S5 come from a second review of
the plan, and T1 from the review of a later change to the tag protection. Where the RTL does not
have the fix yet, the row says so.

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
       ``vp_register_write`` passes: in each mode it rolls back three times to a VP whose cycle
       wrote a register already dirty in the closing epoch and three times to one that wrote a
       clean register, and checks the restored value and the restart PC.
   * - R3
     - A descriptor store to memory and then a doorbell store to a device drain on one AXI ID.
       AXI orders same-ID writes only per slave, so the device can start before the descriptor
       has landed.
     - Medium
     - A device write issues only with no write outstanding, and the next write waits for its B
       (``srr_drain.sv``). A device load is released only after a VP, with the context's journal
       empty and no write outstanding (``srr_sequencer_context.sv``).
     - ``make unit-drain`` (random tests with 5% device entries, checker assertion on issue
       while a device write is outstanding) passes. ``device_once`` passes, and its reference
       model checks both rules and finds no error. ``make unit-sequencer`` (``test_device``)
       checks that a device load is released only after its VP and with the journal empty.
       ``model/srr_protocol.m``.
   * - R4
     - Two writes to a UART transmit register in one epoch need two open entries for one
       address, which breaks the one-open-entry rule.
     - Medium
     - Every later store of the context is held at AWREADY behind an open device entry until the
       VP (see S1), so a second device store goes into the next epoch (``srr_core_port.sv``).
     - ``make unit-coreside`` passes: its port model flags any store accepted behind an open
       device store, and the random masters hit the hold in both ports. ``device_pairs`` stores
       to one device word twice around a memory store and checks that both pushes reach the
       device once and in order.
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
       ``lockstep_load_address`` passes: the base register of core 0 is flipped just before a
       load three times, so core 0 reads a neighbouring word, and each time the block logs an
       AXI mismatch (cause 2), counts it in CNT_RB_AXI and restarts within 25 cycles of core 1's
       differing request.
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
       reaches memory. It passes, and an escalation that a commit-record flip causes (an
       instruction turned into a SYSTEM opcode) is counted as an escalation and checked against
       the error log.
       ``full_journal_error`` passes in both modes: core 0 held at AWREADY by a full journal
       with memory stalled, a parity error, the held store accepted and answered before the
       restart, and the restart within 48 cycles of the flag while memory stays stalled.
   * - R8
     - A device read outstanding at a rollback is done twice: its response is dropped, the
       replay buffer stays empty, and the re-executed load reads the device again. A VP after the
       read is issued but before the load commits releases the buffer too early.
     - High
     - A replay entry per core port is allocated when forwarding issues the read, is filled by
       the response even after a squash, answers the re-executed load, and is released at the
       first VP after the load's commit (``srr_device_replay.sv``, ``srr_forward_memory.sv``).
     - ``device_once`` passes with 12 rollbacks in each mode and 40 side effects.
       ``device_pairs`` adds two device loads back to back: a first version of the entry raised
       the trigger of the second load before the first load's commit was aligned, the VP did not
       release the entry, and the core hung. The trigger now waits for that commit.
       ``make unit-replay`` covers a rollback before the issue, with the read outstanding past
       the restart, after the response, after the commit, a VP between issue and commit, the
       stagger line in lockstep, a consumed entry and a mismatching re-executed load.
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
       ``csr_window`` passes in both modes: a parity error 0 to 5 cycles after ``csrw mscratch``
       escalates with cause 12 when it is flagged before the VP that follows the CSR commit,
       and rolls back when flagged after it. In lockstep the VP comes 3 cycles after the
       commit, so only the error in the commit cycle falls inside the window.
   * - R10
     - A validated, issued entry with a tag upset waits for its repair. Its B frees it, a held
       store reallocates it, and the repair writes the old address over the new entry's tag.
     - Medium
     - An entry is not freed or discarded while its repair is pending. The repair reads the
       entry's word, decodes it with the flop fields and writes the corrected fields back. The
       drain holds the frees of the ring until the write-back, and an entry freed at the edge
       that shows the flip is not repaired. Assertions ``a_repair_keeps_allocation`` and
       ``a_repair_writes_own_allocation`` check that a repair writes only to the allocation it
       started on.
     - ``make unit-journal``: ``repair_around_free`` (free during the repair and free at the
       flip, each with a store waiting to reallocate the head slot of a full ring),
       ``repair_with_waiting_load`` and ``repair_uncorrectable``. ``make unit-drain``:
       ``test_free_hold`` and ``test_tag_upset``.
       No top-level test: a tag upset cannot be injected from the ports, and the specification
       names no injection point.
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
       Every directed test of ``srr_directed_tests.sv`` measures the cycles from the latest
       error flag to the restart of the last core of each rollback and fails above 48.
       ``restore_restart`` raises the second error 2, 9, 15 and 16 cycles after beat 0 on core
       1 in lockstep (16 is after core 0's restart), 15 on core 0, and 2 and 15 in split mode.
       ``retry_limit`` passes (RETRY_LIMIT 0, 1 and 2, and a VP between errors restarting the
       count).
       ``vp_error`` passes: a parity error flagged in the cycle of a VP seen in a reference run
       of the same seed takes no VP and one discard, and the cores restart at the previous VP's
       PC. ``restore_restart`` passes at the last beat (15 cycles after beat 0) since the
       beats start again there and the checkpoint withholds the registered restart; its cases
       on core 0 and in split mode stop at the bench watchdog. Worst figure measured by the directed runs: 24 cycles in lockstep, 22 in split
       mode, from the latest flag to the last restart.
   * - R12
     - Counting all features of the plan gives about 16,500 flops, and sg13g2 has no enable
       flop, so the design comes to about 65,000 cells, past the 40,000 at which a reduced-size
       layout is allowed.
     - Medium
     - Wide word registers (tag fields, checkpoint slots, drain beat buffers) are written through
       ``srr_clock_gate``. The full-size design is synthesized and timed, and the layout runs at
       a journal depth of 32 from the same config.
     - ``make synth``: 130,899 cells, 21,505 flops, 272 clock gates and the two macros, with a
       table per unit. The cell count is far above the plan's figure, mostly per-entry compare
       and parity logic of the tag array, and stands in the README's known issues.
       ``make pnr`` has not been run.
   * - R13
     - One program run per injection at about 30,000 cycles is 6×10^8 cycles for 20,000 upsets,
       about 25 minutes on a 2-core machine with assertions and the model on.
     - Medium
     - Runs carry about one injection per epoch, each classified by the reference model within a
       bound, and the full campaign is a separate make target with a fixed-seed part in CI.
     - ``make campaign`` injects into live journal words, tag flops, checkpoint slots and core
       registers and commit outputs, about one injection per epoch, and classes each one within
       a bound. Only 5 of its 16 shards (300 injections) were run, on the design before tag
       repair was merged, and gave 89.3% against the 99.9% target (README, known issues).
       ``campaign_ci`` is its fixed-seed part in CI and is a listed known failure.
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
     - An accepted device store is a VP trigger, and later stores of the context are held at
       AWREADY while it has an open device entry (``srr_core_port.sv``,
       ``srr_sequencer_context.sv``).
     - ``model/srr_protocol.m`` checks that a device write sees memory as program order had it,
       and fails when the hold is removed. ``make unit-coreside`` checks the hold at the port and
       ``make unit-sequencer`` (``test_device``) the trigger. ``device_pairs`` samples the flag
       word in memory at every doorbell and expects 1 at the first and 2 at the second.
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
       for the VP that releases it. Built (``srr_device_replay.sv``): the second load asks for
       its VP only once the first load's commit has been seen.
     - ``device_pairs`` passes: two device loads back to back with parity upsets.
       ``make unit-replay`` covers a consumed entry and back-to-back loads.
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
   * - T1
     - Two flipped tag bits of an open journal entry pass the tag parity bit. Loads of that word
       miss the entry and return older data from memory until the drain's decode escalates. Two
       flipped tag bits of a validated entry already read by the drain go unseen.
     - High
     - The parity bit is replaced by 7 check bits of a (42,35) Hsiao code over word address,
       mask and device flag. Each entry compares its stored check bits with an encoder of its
       fields, so every single and double flip of the 42 bits is a tag error. The tag repair
       writes new check bits with the corrected fields, and two flipped field bits make its
       decode uncorrectable, which escalates (``srr_journal_tags.sv``).
     - ``make unit-journal``: every pair of tag bits in an open entry, every single bit and every
       pair with a check bit in a validated entry (repaired, check bits compared), and every
       pair of field bits in a validated entry (escalation). ``campaign_ci``.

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
       sources chosen at select, as forwarding does. Cut down as the architecture description
       describes under Protocol models, it passes through 589,868 states in 244 seconds on a
       shared 8-core machine. The counterexample is the top-level run ``vp_load``.
   * - ``make unit-drain``
     - Pass, 34 tests, two of them with the journal holding frees at random and one switching
       modes after partial runs. Sequential bursts at 20-cycle latency and 8 outstanding: 0.988
       beats per cycle in lockstep, 0.995 in split mode.
   * - ``make unit-forward``
     - Pass. Shortest lookup to answer: 2 cycles for in-flight bytes only, 5 for one read or two
       reads in different banks, 6 for two reads in one bank, 4 for memory answering in 2.
   * - ``make unit-journal``
     - Pass at depth 128, with 372 in-flight bypasses, 145 waits for a merge and 1,101 cycles
       with a full in-flight table. Pass at depth 32. In the tag repair cases the repair held a
       waiting load for 3 cycles and the drain's frees for 3 cycles, and a flip in the cycle of
       the free left no repair.
   * - ``make unit-checkpoint``, ``make unit-sequencer``, ``make unit-coreside``,
       ``make unit-hsiao``, ``make unit-replay``
     - Pass
   * - ``make unit-regmap``
     - Pass. Every offset of the register block answers without PSLVERR exactly when the C
       header names it.
   * - ``make top-test``
     - 38 of 44 runs pass. The other six are the listed known failures of
       ``dv/tb/known_failures.list`` at the time of the run: ``campaign_ci``,
       ``restore_restart``, ``device_second_store``, ``drain_device_pending``,
       ``split_rollback_drain``, and ``drain_switch_error``, which passes since the reference
       model was fixed (below). The worst recovery over these runs is 24 cycles from the error
       flag to the last restart (``make recovery``).
   * - ``make formal``
     - The four SymbiYosys proofs pass (abc pdr, unbounded): order and no loss or duplication in
       the core-port FIFO, the pending-store queue and the memory-port skid buffer, and the claim
       accounting of a journal ring of 8 entries. Their concurrent SVA forms pass 200,000 cycles
       of random stimulus in Verilator.
   * - ``make coverage``
     - 97.6% of the RTL lines (2,517 of 2,578) and 96.3% of its branches (1,812 of 1,882),
       merged from the top-level runs. Every cover point of the test plan is hit: an error in
       the cycle of a VP 20 times, an error during a restore 7 times, a full journal while
       memory stalls 9,494 cycles, a load with bytes from both epochs 193 times and SLVERR
       during the drain 9 times. The known failures that stop on an assertion write no data.
   * - ``make mutants``
     - All 30 rows are killed by their unit tests; none is waived and none needed an
       equivalence proof.
   * - ``make perf``
     - Loss 0.00% in lockstep and on both cores in split mode, with no stall cycle of any
       cause, after the epoch close was changed (README). Before that change split mode lost
       3.08%, nearly all of it in the deferral hold.
   * - ``make synth``
     - 130,899 cells, 21,505 flops, 272 clock gates and 2 RAM macros at full size. Worst setup
       slack +1.13 ns at the slow corner before placement.

The top-level runs in the table are those of ``make top-test`` in ``.ci/run`` on the design as
it stands. The results of the directed runs of ``dv/tb/srr_directed_tests.sv`` are these.

.. list-table:: Directed runs
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Result
   * - ``vp_error``, ``vp_register_write``, ``full_journal_error``, ``csr_window``,
       ``retry_limit``, ``lockstep_load_address``, ``containment``, ``reset_first_cycle``
     - Pass. At most 25 cycles from the latest error flag to the last restart.
   * - ``device_order``, ``device_before_issue``, ``device_read_outstanding``,
       ``device_after_response``, ``device_after_commit``, ``device_forced_vp``
     - Pass. Every side effect of the peripheral happens once, and the device writes stay in
       order with the memory writes around them.
   * - ``restore_restart``
     - The lockstep cases on core 1 at 2, 9, 15 (last beat) and 16 cycles after beat 0 pass,
       with 22, 22, 22 and 24 cycles from the latest flag to the last restart. The bench
       watchdog (2,000,000 cycles) then expires in the fifth case, so the cases on core 0 and in
       split mode have not run to completion. Listed as a known failure.
   * - ``device_second_store``
     - Hangs until the bench watchdog. Listed as a known failure, not yet analysed.
   * - ``drain_device_pending``
     - Core 1 receives a B response with no write accepted, then the run hangs until the
       watchdog. Listed as a known failure, not yet analysed.
   * - ``drain_switch_error``
     - Pass. Lockstep to split and back under traffic with a parity error in two handshakes.
       It failed for a while on a reference-model fault: memory writes carry one AXI ID, and
       the model gave a burst of ring 1 to ring 0 when both rings held the same words. The model
       now prefers a ring whose validated entries cover the whole burst.
   * - ``split_rollback_drain``
     - Fails its check that the other ring drains a write during each recovery in 2 of 5
       recoveries per direction. Every recovery restarted within 48 cycles and the other
       context was not disturbed. Listed as a known failure; the check may be wrong.

``make pnr`` has not been run for this table.
