Sioule-RRU design review
========================

The architecture plan was checked by a review of the plan before design work began. Each finding
R1 to R14 below names a case that broke the plan, its severity, the change made to the plan or the
reason for none, and the test or run that covers it. Cases S1 to S5 come from a second review of
the plan. Rows R15 to R25 come from a review of three later architecture changes (the epoch close
after the VP, the drain stop in the error-flag cycle with withheld restarts, and the Hsiao code
on the journal tags), each of which has a row of its own. Where the RTL does not have the fix
yet, the row says so.

Rows from R26 on come from a review of the fixes made after that review: the memory port's AW hold
after a stop and its W allowance, the drain stop on a trap-window escalation and the withheld
restarts, the discard held over a waiting epoch close, the scrub verdict in the VP conditions, the
newest-entry check of forwarding and the withheld mirrored responses in lockstep, and then two
journal changes: the classing of errors in a closing epoch's entries as validated, and the VP held
off by an open tag that fails its check with ``a_one_open_per_word`` left to entries whose tag code
holds. The RTL of each change was worked through cycle by cycle on cases that make requests meet on
one entry, word or queue in the same or adjacent cycles, with stops and escalations against a memory
that holds AWREADY low, rollbacks whose discard meets a waiting close, VPs in the scrub read and
decode cycles, and upsets that land in the VP cycle or in the close window. A row is added only for
a fault that a run shows. The changes in which no fault was found are listed, with the cases worked
and the runs made, under `Changes without a finding`_.

Rows from R29 on come from a review of the changes made after that review: the tag array's closing
bit taken from the pending validate alone (the fix of R27), the drain's frees released after a
failed tag repair (the fix of R28), the parity inputs flagged during a rollback with ERR_ADDR 0 for
a parity error, the ranking of the two checkpoint files' reports in lockstep (the fix of R26), the
VP held off by an open tag that fails its check in the VP cycle, the two open entries of one word
allowed after a store lands beside a flipped open tag, and the classing of ECC and tag errors in
closing entries as validated data in the tag check, the repair and the load and drain decoders.
The review read the RTL of each change, the checkers changed with it, and the sections of the
interface specification and the architecture description that it touches. It worked cases through the logic cycle by cycle: upsets first checked in the VP cycle, in the cycle
after it and in the close cycle, with the validate taken at once or held pending, a repair that
fails while memory holds AWREADY low and BVALID late, a parity input pulsed and held high in every
state of the context, and reports of both checkpoint files in one cycle. The retry count of errors
flagged during an abort, which changed beside these fixes, was read only where the parity inputs
meet it.

Rows from R30 on come from a review of the changes made after that review: the lockstep abort
that lasts until the cores have been halted for three cycles (R22), the PC of core 0's record in
ERR_ADDR on a commit mismatch, the split of ``srr_journal.sv`` into ``srr_journal_insert.sv``,
``srr_journal_status.sv`` and ``srr_journal_tag_reduce.sv`` and of the counters of
``srr_apb_regs.sv`` into ``srr_apb_counters.sv``, the per-bank closing bit that the journal hands
to the tag array and to forwarding, and the fix of R29. The review read the RTL of each change and
the sections of the interface specification that it touches, and worked the sequencer cases cycle
by cycle: errors flagged in each cycle of a lockstep abort and in the first restore cycle, with
cores that halt one and two cycles after ``abort`` rises, a compared pair with one valid record,
and a parity input pulsed and held in every state of a context around a DRAIN handshake. Each
split module was run beside the module it replaced, on the same random stimulus, with every output
compared in every cycle.

Row R31 is a fault of the drain handshake found in a top-level case after those reviews. Its fix
was reviewed in the same way, from the requirements, the interface specification and the changed
RTL, with cases worked cycle by cycle and run on copies of the top-level bench.

Row R33 is a fault of the lockstep ports found in a top-level case. Its fix was reviewed from
the interface specification and the RTL of the sequencer, the core ports, the lockstep unit and
the restore streamers, with START and RESUME, loads and stores, both ports, both modes and a
RESUME that changes the mode worked cycle by cycle. The same review checked that the pending-store
queue, which went back to one comparator after the head select for the layout of the commit
interface, leaves the ports of ``srr_commit_if`` unchanged. Yosys proved the two versions equal
at every output and flop from any state in which their flops are equal (``equiv_induct``, with the
asynchronous reset modelled as synchronous), and a bounded check from reset to 8 cycles passed.
Neither part found another fault.

Row R32 comes from a review of the sequencer's copies of CTRL.MODE and INTERVAL and of its
shorter paths from the error reports to the VP, made from the same documents, the changed RTL and
the units that report errors, with cases worked cycle by cycle and run on the sequencer bench.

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
       watermark triggers most VPs. After the epoch close change (R15) ``make perf`` measured
       0.00% in both modes (see `Runs`_).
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
       beats start again there and the checkpoint withholds the registered restart, and so do
       its cases on core 0 and in split mode. Worst figure measured by the directed runs: 24 cycles in lockstep, 22 in split
       mode, from the latest flag to the last restart.
   * - R12
     - Counting all features of the plan gives about 16,500 flops, and sg13g2 has no enable
       flop, so the design comes to about 65,000 cells, past the 40,000 at which a reduced-size
       layout is allowed.
     - Medium
     - Wide word registers (tag fields, checkpoint slots, drain beat buffers) are written through
       ``srr_clock_gate``. The full-size design is synthesized and timed, and the layout runs
       unit by unit at a journal depth of 32 from the same config and SDC.
     - ``make synth``: 130,899 cells, 21,505 flops, 272 clock gates and the two macros, with a
       table per unit. The cell count is far above the plan's figure, mostly per-entry compare
       and parity logic of the tag array, and stands in the README's known issues.
       ``make pnr``: the memory port is laid out with every net routed, no router DRC violation
       and positive slack at both corners. The other units have not finished, as the README's
       known issues say.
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
   * - R15
     - Reviewed architecture change, epoch close after the VP. The earlier rule required the
       in-flight store table to be empty at the VP. A store spends its port-queue cycle and three
       cycles in the table, so at one store in four instructions the conditions seldom held, every
       watermark VP ran into the write hold, and split mode lost about 3% of its commit rate to that
       hold.
     - High
     - The VP waits only until every store of the closing epoch has made its coalesce or allocate
       decision. The journal keeps the validate pending until those stores have landed, takes no
       store of the ring while it is pending, and ignores a discard that arrives then. Recomputed
       for the commit rate: the ring's intake pauses 1 or 2 cycles per VP (longer only while the
       bank is busy), which the 4-entry port queue absorbs at one store in four, so a VP still costs
       no stall. A load in the window finds the closing stores in the in-flight table or as open
       entries, which gives the same bytes. Findings R16 to R19 come from the review of this change.
     - ``make perf`` (0.00% loss in both modes after the change, see `Runs`_). No test yet puts a
       load, a device load, a rollback or an error into the close window, and the protocol models
       section does not say that ``model/srr_pipeline.m`` has the pending validate.
   * - R16
     - Lockstep. At a VP in cycle t store M of the closing epoch is in the select stage. In t+1 and
       t+2 its bank serves a drain read and a forwarding read, so M still waits in the write stage
       in t+2. An error detected in t reaches the sequencer in t+1, and in t+2 the rollback drops
       the context's stores in the insert pipeline and the in-flight table, as the Recovery
       section of the interface specification says. M is dropped although its VP has been taken
       and the restart PC lies past it, so M never reaches memory. The Conditions section of the
       same document says that a rollback in the close window discards only the next epoch, and
       the architecture description says only that the journal ignores the discard, not that the
       squash spares closing stores. Whether a discard in the validate cycle itself counts as
       arriving while the validate is pending is not stated either. Applied at that edge with
       the old start, it would drop the closing entries the same way.
     - High
     - The journal already kept the closing stores: it drops nothing of a ring at any stage from
       the select stage to the in-flight table while the ring's validate is pending, the validate
       cycle included, and the next epoch's stores wait at the intake until then. It used to
       ignore such a discard altogether, which left the claims of stores squashed at the port
       behind (``device_second_store``). It now holds the discard and applies it in the cycle
       after the close, when the ring has no entry of the discarded epoch left. The Recovery
       section of the interface specification now keeps the stores of a closing epoch out of the
       squash, as its Conditions section does.
     - ``device_second_store`` (split mode, a rollback whose discard meets a waiting close)
       passes. Assertions ``a_discard_not_lost`` and ``a_discard_returns_claims`` in
       ``srr_journal_checker.sv``. ``landing_rollback`` flags a parity error one cycle after a VP
       whose closing entries are not all validated one cycle after it. Its split variants pass,
       and every closing store reaches memory once. Its lockstep variants find no such VP, so no
       test yet holds a lockstep store in the write stage by bank traffic (a known failure).
   * - R17
     - Split mode, ring 0 empty and the drain idle. Core 0 stores to memory word M in cycle a and
       issues a device load right behind it. M allocates a new entry and is in the select stage at
       a+3, when the device trigger takes the VP. At a+4 M is in the write stage, so the ring count
       (tail minus head) is still 0, and the device load finds the journal empty and the drain idle
       and is released. Its read reaches memory a few cycles later, while M is validated at a+5 and
       its AW leaves the memory port at a+11 at the earliest. The device read overtakes the earlier
       store, which the device-load rule exists to prevent. In the same way the VP of a drain
       handshake, taken while the last allocating store of an otherwise empty ring is still landing,
       lets DRAINED rise before that store lands, and a mode change in the window then clears the
       ring under it.
     - High
     - The RTL does not show the case. Its journal-empty status, which both the device-load
       release and DRAINED use, already required a zero claim count (which takes a store from its
       reservation at the port to the free of its entry), an empty in-flight table and an empty
       match stage, so M keeps the ring from reading empty until its entry has drained. The
       documents named only the ring count. The status now also requires no pending validate,
       which the claim count already implied, and the Device loads section of the interface
       specification defines a journal empty in these terms for both uses.
     - ``make unit-journal`` checks in every cycle of its random and directed traffic that a ring
       reads empty only with no store of its context held anywhere, and has a directed case with a
       VP that meets the last store in the insert pipeline. The check found no violation in the
       random phases before the change (about 90,000 ring checks) or after it (44,256 checks, the
       directed case included).
       At the top level, ``device_behind_store`` puts a device load right behind a store in each
       of 12 steps, and ``drain_behind_store`` writes COMMAND.DRAIN 1 or 3 cycles after a store's
       AW handshake. The memory model checks that every device read follows the B of every
       earlier write of its context, and the test checks that STATUS.DRAINED reads 1 only after
       the store's B. Both pass in lockstep and split mode.
   * - R18
     - RETRY_LIMIT 0. At a VP in cycle t store M is in the write stage, and a drain read holds its
       bank for a cycle, so M lands at the end of t+1 and its entry E is validated at the end of
       t+2. A single tag flip in E becomes visible in t+2, while E is written and not yet validated,
       so it is reported as an error in open data. The rollback cannot discard E, because E belongs
       to the epoch that the VP closed, yet it escalates with cause 11. With a higher limit it is a
       rollback that discards nothing, counted in CNT_RB_TAG and in the retry count of the next
       epoch, and E is repaired after the validate all the same. A single ECC error in E found by a
       load in t+2 takes the same path.
     - Low
     - Fixed. A tag error, or an ECC error that a load finds, is classed by the epoch that holds
       the entry in its flag cycle, so the entries of the closing epoch are validated data from
       the cycle after the VP (Journal errors at a VP in the interface specification). The journal
       qualifies a ring with a closing bit, the VP pulse ORed with the pending validate, and every
       unvalidated written entry of such a ring belongs to the closing epoch. The tag array then
       raises no open report and starts the repair, and forwarding classes a read granted while
       the validate is pending as validated. Because a check error found in the VP cycle is no
       longer rolled back, a tag error in any entry now holds its ring's requests. A repair whose
       entry takes a landing closing store after its read writes nothing back. The drain and the
       insert decode never see a closing entry. This change has not had an independent review.
     - ``make unit-journal`` flips one or two tag bits of a closing entry in the VP cycle and in
       the cycle after it, while a store of the epoch lands in another entry or in the flipped
       one, and sees each upset reported as cause 7 in validated data, repaired or escalated, and
       never as open data. ``make unit-forward`` reads closing entries with single and double
       upsets in a directed case and during the closes of its random traffic. Assertions
       ``a_no_open_tag_report_in_close`` and ``a_repair_keeps_landed_fields`` in
       ``srr_journal_checker.sv`` and ``a_closing_read_validated`` in ``srr_forward_checker.sv``.
       No top-level run places a tag upset in a closing entry yet.
   * - R19
     - The scrubber reads the dirty log slot of word k in cycle S and decodes a double error in S+1
       (timed as the restore streamer). The sequencer sees the registered report only in S+2, and
       the VP conditions do not include a scrub decode, so a VP taken in S or S+1 flips word k onto
       the corrupted slot. The report, classed as an error in a log slot, then rolls back, and the
       restore stream decodes the double error in the new checkpoint and escalates. The interface
       specification lets an error flagged in the cycle of a VP win, so the expected outcome is a
       rollback to the previous checkpoint and no reset.
     - Medium
     - A VP condition. Holding the flip of word k until the verdict cannot give a rollback, because
       the VP has closed the epoch by then. No VP is taken in the cycle in which the scrubber
       decodes a double error in a dirty log slot of the context (S+1), and the report blocks the
       VP of S+2, so the error rolls back. The signal is qualified by the verdict, because in
       lockstep the two files are scrubbed at drifting positions and unqualified marks could hold
       off every VP. A VP in S comes before the error flag, so the slot is checkpoint data by then
       and the error escalates, as the interface specification now states. Fault-free runs never
       wait.
     - ``make unit-checkpoint`` injects the double error, takes a VP in S and checks the
       escalation, then wants a VP in S+1 as the sequencer rules it and checks the rollback class
       and a clean restore of the previous checkpoint (it failed with the signal tied low).
       ``make unit-sequencer`` checks that the signal holds off only its own context's VP.
       ``make perf`` covers the commit rate.
   * - R20
     - Reviewed architecture change, drain stop in the error-flag cycle and withheld restarts.
       Without it, an escalation is decided at D+2 while the drain can hand an AW to the memory
       port at D+1, so an AWVALID rises after the flag. A second error reported in the cycle of
       the last restore beat starts the beats again while the restart that the checkpoint has
       registered still goes out, so a core restarts in the middle of a new restore.
     - High
     - The drain and the memory port's AW intake stop at D+1 from the OR of the registered reports,
       before the escalation is decided, and resume in the next cycle after a rollback. A new
       restore pulse withholds a restart that the checkpoint has already registered, and an abort
       withholds core 1's pending restart in lockstep. Recomputed: recovery is D+25 in lockstep. A
       second report at the last beat ends about 23 cycles after its detection by the restore
       timing (22 measured). A report in core 0's restart cycle ends at most 26 cycles after its
       detection, with a core that takes the full 2 cycles to halt. All are within 48. Each flag
       costs the drain one cycle, so the fault-free commit rate is unchanged. Findings R21 and R22
       come from the review of this change.
     - ``containment``, ``containment_ecc`` (with AWREADY held low across the flag) and
       ``restore_restart`` (all seven cases) pass. ``make unit-sequencer`` measures the last-beat
       case, and ``make unit-drain`` places AWs in the memory port's register slice at the flag.
   * - R21
     - Memory holds AWREADY low. AW a is presented on the memory port and the drain hands AW b to
       the port's register slice in cycle D-1. In D a load decodes a double error in a validated
       entry. The stop at D+1 takes nothing new, but when memory raises AWREADY, AW b follows AW a
       with AWVALID staying high, and its beats follow, so a write that was not presented at the
       flag issues after it. Also, the interface specification defines the flag as the cycle of
       detection, while the stop acts one cycle later, so an AW handed to the port in D rises in
       D+1. The repair outcome reaches the sequencer two cycles after its decode, so after an
       uncorrectable repair an AWVALID can rise up to two cycles after the flag. An escalation on
       a trap or SYSTEM record retired during the abort stops the drain only one cycle after its
       decision, as the architecture description states, so AWs handed over between the
       rollback's flag and that cycle also issue after the flag.
     - Medium
     - Fixed. Once memory takes the presented AW in or after a stop cycle, the memory port keeps
       AWVALID low and holds the queued AW for as long as the stop lasts, and it sends a W beat only
       after the beat's AW has been presented, so the beats of a held AW never reach memory. The
       escalation request of a trap or SYSTEM record retired during an abort stops the drain in the
       cycle of the decision. The interface specification now defines the escalation flag as the
       cycle before ``reset_request_o`` rises and gives its delay from detection for every error
       source. The writes issued between a rollback's flag and a later trap-window escalation carry
       validated data that the error did not touch, and they are allowed.
     - ``make unit-drain`` (``stop_skid`` cases with AWREADY held low and two AWs in the port) and
       ``make unit-sequencer`` (``system_late``, ``system_split``, ``checkpoint_double``) pass.
       Top level: ``containment_ecc`` and ``system_abort_escalate``.
   * - R22
     - Split mode, core 0's parity input stuck high from cycle x. Context 0 rolls back once. Every
       later report reaches the sequencer before the restart, starts the beats again without a new
       abort and is not counted as a rollback, so context 0 never restarts and never escalates.
       Every report also stops the drain for its cycle. The documents give one OR of the registered
       reports, and it has to take both contexts because an escalation of either stops all writes,
       so ring 1's lane stops in every cycle, ring 1 fills and core 1 waits at AWREADY for good.
       Split mode should keep core 1 running, and the interface specification says that the drain
       keeps running during a rollback. In lockstep the same input leaves the block restoring
       with no escalation.
     - Medium
     - The sequencer counts every rollback and every restart of the restore toward RETRY_LIMIT
       (at most 15), and the parity inputs are flagged during the whole rollback. An error flagged
       while the context aborts is not counted, because one upset can be reported in several
       cycles (an open tag error is reported until the discard). In lockstep the abort lasts
       until the cores have been halted for three cycles, so that a parity report that comes with
       one of core 0's records still in the stagger line falls inside it as well. A persistent
       error therefore escalates on its (RETRY_LIMIT + 1)-th counted error, at the cycle given in
       the Retry limit section of the interface specification (R + 2 to R + 5 cycles after the
       first flag), and the drain of the other ring stops for at most 18 cycles in split mode.
     - ``make unit-sequencer`` (``held_error``) holds an error high with RETRY_LIMIT 0, 1 and 3
       in both modes and sees the escalation R + 3 cycles after the first flag in split mode and
       R + 5 in lockstep (its cores halt two cycles after abort rises), with no restart.
       ``abort_end`` sees a second report in the last cycle of the abort change nothing and one
       in the first restore cycle escalate with RETRY_LIMIT 1. Top level: ``parity_stuck``.
   * - R23
     - Reviewed architecture change, journal tag protection. Two flipped bits in the tag of an open
       entry passed the parity bit, so a load missed the entry and returned older memory data.
     - High
     - One parity bit per entry is replaced by the 7 check bits of a (42,35) Hsiao code over the
       word address (30), mask (4) and device flag (1). The syndrome is formed in every cycle and
       any nonzero value is a tag error. In an open entry it rolls back, and in a validated entry it
       starts the tag repair, which decodes the entry's SRAM word with the (75,67) code against the
       flop fields and writes back the corrected fields and check bits. An uncorrectable repair
       decode escalates, and the entry is neither freed nor discarded while its repair is pending.
       Every odd number of flips and every double flip is detected. Recomputed cost per entry: 46
       flops instead of 40 (768 more at 128 entries), and about 111 two-input gates for the syndrome
       and its nonzero test instead of 35 for parity, about 9,700 more gates in all before synthesis
       shares terms. A distance-3 code with 6 check bits would also detect every double flip, for
       one flop and about 16 gates less per entry. A double flip in a validated entry now escalates
       through the repair, also when the drain has already read the entry out. Findings R24 and R25
       come from the review of this change.
     - ``make unit-journal``: every pair of the 42 tag bits in an open entry (rollback report),
       every single bit and every pair with a check bit in a validated entry (repaired, check bits
       compared with an encoding from the code's columns), and every pair of field bits in a
       validated entry (uncorrectable repair decode, escalation). ``campaign_ci`` passes with no
       tag upset masked or missed. The full ``make campaign`` has not been run on the change.
       ``make synth``: 133,054 cells and 22,273 flops in all, of which the tag array takes 34,270
       cells and 5,888 flops. Worst setup slack +0.981 ns, on the path from the repair decode
       through the tag encoder into the check bits.
   * - R24
     - The ``newer_open`` and ``newer_validated`` flops of an entry mark a newer entry of the same
       word, and forwarding skips an entry whose ``newer_validated`` is set (modelling rules in the
       architecture description). Neither the tag code nor the state cross-check covers them. Memory
       stalls, and word A has two validated entries, E1 with byte 0 = 0x11 and ``newer_validated``
       set, and the newer E2 with byte 0 = 0x22. A flip clears E1's ``newer_validated``. A load of
       byte 0 then finds two newest validated entries, for which the documents give no rule. If the
       select takes E1, the load returns 0x11 and no error is reported. This is the stale-data
       symptom that R23 is meant to close.
     - High
     - Forwarding checks at every lookup that at most one validated match of the word has
       ``newer_validated`` clear, and reports more than one as a journal state error (cause 9),
       which escalates and squashes the load before its answer. No candidate is not reported: the
       lanes then wait for every entry validated at the lookup to drain and read memory, which
       gives the newest byte, and it also occurs without an upset when a load waits in the match
       stage during a tag repair while its ring is validated. ``newer_open`` is not read by
       forwarding, and a cleared ``newer_open`` surfaces at the next VP as a cleared
       ``newer_validated``, which the same check catches.
     - ``make unit-forward`` places two validated entries of one word so that the OR of their slots
       is the older one, clears the older entry's flag and checks the state error and the squash
       (without the check the load returned 0x11), then sets both flags and checks a correct
       answer with no error. Assertion ``a_newest_conflict_reported`` in
       ``srr_forward_checker.sv``. No top-level run injects into the newer flags.
   * - R25
     - The requirements ask the self-test to exercise the Hsiao checkers and kyupy to find at least
       95% of their stuck-at faults. R23 adds 128 (42,35) checkers, more than twice the gates of the
       present 5 journal decoders, 4 checkpoint decoders and the comparator together, and the
       self-test has no path into them. Counted in the fault list they pull the figure far below
       95%. Left out, a stuck-at-0 error output disables the tag check of its entry with nothing to
       show it at startup.
     - Medium
     - Fixed with a tag self-test run (ST_TAG_COMMAND, ST_TAG_STATUS) instead of the AND and OR
       of the flags first proposed, so that every verdict passes through the reduction and the
       address path of a real tag error and the failing entry is named. With the journal empty in self-test, ``srr_tag_selftest`` writes 48 tags
       into one entry after the other through the tag write path, 11 of them with one or two
       flipped bits, reads each verdict from the journal's tag error report with its word
       address, and clears the entry. Software reads the fail flag, the count and the first
       failing entry. Journal reports are masked while self-test is on. The validated half of
       the reduction is not exercised, because a validated tag would start a repair.
     - ``make unit-tagselftest`` at depths 128 and 32: a clean run in both modes, one entry's
       check output forced to 0 (reported as that entry), forced to 1 (every entry fails), its
       syndrome tree forced to 0 and the open-error reduction forced to 0, with the run length
       and the listed tags checked. ``make selftest-coverage``: 98.89% of the faults of the tag
       checker, counted for 128 entries, 72.52% of the tag error reduction and 95.69% of its
       word-address cones, 97.28% over all checkers.
   * - R26
     - Reviewed change, scrub verdict in the VP conditions (R19). Lockstep, with every checkpoint
       word dirty. In cycle S the scrubber of file 1 reads the log slot of word 17, which holds a
       double error, and the scrubber of file 0 reads a slot with a single error. Both decode in
       S+1. The verdict holds off the VP of S+1, but ``srr_checkpoint.sv`` merges the reports of
       the two files into one and takes file 1's only when it is uncorrectable and file 0's is
       not, so in S+2 the sequencer sees only the corrected error of file 0. The VP of S+3 makes
       the corrupted slot the checkpoint of word 17, and the scrubber later reports it twice as an
       uncorrectable error in validated data, which escalates. The interface specification says
       that a double error in a dirty log slot always rolls back.
     - Low
     - Fixed. In lockstep ``srr_checkpoint.sv`` now ranks the two files' reports as the streamer
       ranks its two ports: a double error in checkpoint data first, then a double error in a log
       slot, then a corrected error. The corrected error of the other file is then not counted in
       that cycle, but its correction is still written back. Assertion ``a_log_double_merged`` in
       ``srr_checkpoint_checker.sv`` checks that a log-slot double error of either file is
       reported.
     - ``make unit-checkpoint`` now runs the case ``test_scrub_pair`` and passes: the VP is held
       in S+1, and the report in S+2 is the double error at address 0x71 in open data, which
       holds the VP of S+2. The testbench has no sequencer to roll back, so it takes the VP in
       S+3, after which the slot is checkpoint data and is reported validated and uncorrectable
       as expected. Before the fix the only report in S+2 was the corrected one at 0x11.
   * - R27
     - Reviewed changes, the VP held off by an open tag that fails its check, and the classing of
       errors in a closing epoch as validated, taken together. The first adds the tag array's
       open check error to the journal's busy decode, which is a VP condition. The second reports
       that open check error only while the ring's closing bit is low, and forms the closing bit
       from the VP pulse ORed with the pending validate. Merged, the VP of each context depends
       on itself with no flop between: ``conditions`` and ``vp_o`` in
       ``srr_sequencer_context.sv``, ``validate_request`` and ``journal_seq_decode_busy_o`` in
       ``srr_journal.sv``, ``bank_closing`` and ``bank_check_open`` in ``srr_journal_tags.sv``
       (now ``bank_closing`` in ``srr_journal.sv`` and ``bank_check_open`` in
       ``srr_journal_tag_reduce.sv``).
       When an open tag first fails its check in a cycle with a trigger pending and every other
       condition met, a taken VP (the error is classed validated and repaired, or escalates) and
       a held VP (the error rolls the epoch back) are both consistent. The two changes also
       specify these two different outcomes for that cycle in the interface specification. Each
       change elaborates clean alone, and the RTL merges with no conflict.
     - High
     - Fixed. The VP stays held off by an open tag that fails its check, and the tag array
       takes its closing bit from the pending validate alone, so no VP is taken in a cycle in
       which an open tag fails and the loop is gone. The Journal errors at a VP section says that
       a tag error is found in the closing epoch only from the cycle after the VP, and
       ``a_no_open_tag_report_in_close`` checks the report against the pending validate.
     - ``make elab`` failed on the merge of the two changes at JournalDepth 32 and 128 with two
       logic loops, one per ring, through the lines above, and passes with the fix.
       ``tag_open_vp`` places open tag upsets in VP cycles.
   * - R28
     - Found by a top-level run, not by the review. Split mode, RETRY_LIMIT 0, memory writes held
       200 cycles. Two word-address bits of a closing entry's tag flip one cycle after its VP, the
       repair decode is uncorrectable and the block escalates with cause 7. The failed repair kept
       the drain's frees held, so BREADY stayed low, and 2,000 cycles later memory had taken 8 AW
       and 8 last W beats but returned only 3 B.
     - High
     - Fixed. A failed repair writes nothing, so it releases the frees of its ring, and the drain
       takes the B of every accepted write after the escalation. ``a_repair_holds_free`` and
       ``a_repair_keeps_allocation`` leave out the failed state.
     - ``close_window_error`` (double tag upsets in split mode) passes in ``make top-test``, and
       the double-flip cases of ``make unit-journal`` check that the frees are released.
   * - R29
     - Reviewed change, parity inputs flagged during a rollback, worked with a held error input.
       Lockstep, RETRY_LIMIT 3, memory writes taking 150 cycles. COMMAND.DRAIN is written, the
       cores halt, the drain VP is taken, and the context waits for its journal to drain
       (CTX0_STATE DRAINING, OCCUPANCY 59). Core 1's parity input is then held high. The Retry
       limit section lets a persistent error escalate after at most RETRY_LIMIT + 1 errors, and
       the Drain handshake section recovers an error during the handshake before it goes on.
       ``srr_sequencer_context.sv`` classes an error as a rollback only while the context runs or
       restores, so every report is logged and counted in ERR_COUNT and nothing else happens,
       while ``srr_sequencer.sv`` stops the drain in the cycle of every report. 1,000 cycles after
       the first flag the block had not escalated, had issued no AW, and STATUS.DRAINED was 0.
       The handshake hangs with no reset request. In split mode a held input of core 0 stops the
       drain of both rings in the same way (OCCUPANCY 113, no AW in 1,000 cycles). A single
       parity pulse in that state is logged and neither rolls back nor escalates. The fault is
       older than the change, because the commit squash that used to mask the parity inputs is
       low in that state.
     - Medium
     - Fixed. A context that waits for its drain has no open epoch, and its cores are restored
       before they run again, so the specification now counts it among the contexts that do not
       run (Requests while a context does not run). An error of such a context that would roll
       back is logged and counted in ERR_COUNT, starts no rollback, is not counted toward
       RETRY_LIMIT and no longer stops the drain (``srr_sequencer.sv``). An error flagged while the
       context halts for the handshake, before its drain VP, still rolls back.
     - ``parity_drain_wait`` now expects, in both held variants and the pulsed one, STATUS.DRAINED
       with no abort, rollback or escalation and the error counted in ERR_COUNT, and the pulsed
       variant then resumes and ends with the golden state. ``make unit-sequencer`` passes.
   * - R30
     - Reviewed change, the lockstep abort that lasts until the cores have been halted for three
       cycles. Lockstep, cores that halt one cycle after ``abort`` rises. Core 1's record differs
       from core 0's record of the pair, so a commit mismatch is flagged in cycle f with the PC of
       core 0's record. Core 0's parity input is high in cycle f, the last cycle in which it can
       present a record before the halt, so that error is flagged in f+3. The abort now ends in f+4, so the parity
       error falls inside it and is not counted, as the Retry limit section says. The sequencer
       holds a rollback's own report until the abort ends, because a trap or SYSTEM record retired
       before the halt can still turn the rollback into an escalation, but it logs a report flagged
       during the abort at once. The log therefore takes the parity error (ERR_INFO cause 3,
       ERR_ADDR 0), and the mismatch, released in f+4, is dropped. The Error log section keeps the
       first error reported since the log was cleared. With an escalation the log loses the cause
       of the reset request: a parity error in f, a corrected drain error in f+1 and a SYSTEM record
       that core 0 retires in f+2 leave cause 5 at the drain error's address in the log, while the
       block escalates with cause 12. The hold is older than the change and gives the same result
       in split mode. The change widened the window in lockstep from two cycles to at least four,
       and the parity reports of core 0's last records, which it moved into the abort, now always
       land in it.
     - Medium
     - Fixed in the sequencer. It keeps one report slot for the log. A rollback's own report
       waits in the slot until its abort ends and is then logged, with cause 12 if the context's
       own trap or SYSTEM record escalates the abort. Every report that either context flags
       while the slot is full is dropped. The Error log section of the register description now
       says so, and it gives one rule for an escalation after a logged or held error: the
       log keeps the earlier error, and a held report that a SYSTEM record escalates is logged
       with cause 12.
     - ``log_order`` (new in ``make unit-sequencer``) has four cases. In lockstep a parity
       report follows a commit mismatch by 1 and by 3 cycles. In split mode a corrected report of
       context 1 follows a parity error of context 0 by one cycle. The last case flags a parity
       error, a corrected drain error and a SYSTEM record in consecutive cycles. All four fail on
       the old sequencer and pass now, and the new assertion ``log_in_flag_order`` of the
       sequencer checker fails on the old sequencer as well. At top level ``abort_log_first``
       now passes and has left the known-failure list, and ``abort_stagger_parity``,
       ``commit_mismatch``, ``commit_valid_mismatch``, ``retry_limit``,
       ``system_abort_escalate``, ``system_escalation``, ``containment``, ``restore_error``,
       ``vp_error``, ``parity_stuck`` and ``campaign_ci`` pass. ``make top-test`` as a whole and
       ``make synth`` were not run for the fix.
   * - R31
     - Drain handshake with B responses that a halted core has not taken. Lockstep, core 0's
       stores with AWID 11 and 2 accepted in cycles t and t+1, B 11 shown to core 0 with BREADY
       low and B 2 behind it, core 1's mirrored copies two cycles later, and both cores holding
       BREADY low from the halt request on, which the core requirements allowed. STATUS.DRAINED
       rose once the journal was empty, so CTRL.MODE could be set to split with both B's still
       owed. The mode change flushed core 1's owed lists, and after RESUME core 1 never got the
       B of its store 2. From split to lockstep, the B's still queued in port 1 were flushed when
       the port was disabled, and a B held toward core 1 from split mode was shown to core 1
       alone, so the two cores no longer saw the same inputs. No design can deliver such a B
       after a restart into lockstep, because core 0 would be shown a B that core 1 never issued.
     - High
     - Fixed in the sequencer. From its drain VP until it is drained, a context raises
       ``abort`` and the port squash of its cores, so each core takes and discards what it is
       owed and core 1 in lockstep is answered from its owed lists. The context reports DRAINED
       only once every core port and the lockstep unit owe nothing (``port_seq_answered_o``,
       ``lockstep_seq_answered_o``). The core requirements now say that after the abort of a
       drain wait a halted core takes its owed responses without waiting for its restart, and
       the Drain handshake section says what step 2 waits for.
     - ``drain_owed_lockstep_to_split`` and ``drain_owed_split_to_lockstep`` fail on the old RTL
       (core 1 shown every later B one write late, STATUS.DRAINED read with two B's owed to each
       core, and in lockstep core 1's inputs differing from core 0's) and pass with the fix.
       ``make unit-sequencer`` checks the wait with unanswered cores in both modes, and
       ``make unit-coreside`` the answered flags against the cores' own records. The assertions
       ``drained_when_answered`` and ``mode_change_when_answered`` are new in the sequencer
       checker
   * - R32
     - Core 1's report in the cycle of a CTRL write to lockstep. Split mode, drained, core 1's
       parity input high in the access cycle of the write of CTRL.MODE = 0. The commit interface
       registers the report with the mode of that cycle and hands it to context 1 in the next
       cycle, but the sequencer routed it with the new mode, in which context 1 takes no commit
       report, so it was neither logged nor counted. The interface specification says that an
       error of a context that does not run is logged and counted.
     - Low
     - Fixed in the sequencer, which routes the reports with its registered copy of the mode,
       one cycle behind CTRL like the units that report
     - ``test_mode_change_report`` of ``make unit-sequencer`` fails on the old RTL (nothing
       logged, ERR_COUNT unchanged) and passes now
   * - R33
     - Core 1's load in the access phase of START or RESUME in lockstep. The context is drained
       or halted after reset, and core 1 presents a load in the access cycle of the COMMAND
       write while core 0 presents nothing. The port accepts it, but the squash of an idle port
       came from the context state alone and ended in the next cycle, some 20 cycles before the
       restart. Port 1 then counted as disabled and dropped its read order with the answer still
       queued, so core 1 got no R before its restart and from then on was not shown the R's
       that core 0 was shown.
     - High
     - Fixed in the sequencer. A flag per port holds the squash from the idle state until that
       core's own restart, as after a rollback. The interface specification now says that the
       port answers until the restart. Three assertions of the sequencer checker hold the squash
       at the port until the restart and end it there
     - ``resume_load`` (RESUME, SEQUENCE load) and ``start_load`` (START, plain load and
       SEQUENCE load) fail on the old RTL with the load answered after core 1's restart and pass
       with the fix. ``port_squash_out_until_restart`` fails on the old sequencer in
       ``make unit-sequencer``

Changes without a finding
-------------------------

The review found no failing case in these changes. The table names the cases that were worked
through in the RTL and the runs made on them. A case listed here was traced, not simulated,
unless a run is named.

.. list-table:: Changes reviewed without a finding
   :header-rows: 1
   :widths: 20 56 24

   * - Change
     - Cases worked through
     - Runs
   * - Memory port AW hold and W allowance (``srr_mem_port.sv``)
     - AWREADY low at a stop with one AW presented and one queued behind it, memory taking the
       presented AW in the stop cycle and in a later stop cycle, an empty slice at the stop, a
       one-cycle rollback stop and a lasting escalation stop, back-to-back AWs after a handshake,
       a memory that waits for WVALID before AWREADY, and the width of the beat count at 8
       writes outstanding of 4 beats. AWVALID and WVALID never fall without a handshake, and no
       W beat passes the beats of the presented AWs.
     - ``make unit-drain`` and ``containment_ecc`` pass
   * - Drain stop on a trap-window escalation and withheld restarts (``srr_sequencer.sv``,
       ``srr_sequencer_context.sv``, ``srr_drain.sv``)
     - A SYSTEM record of core 0 in the stagger line when a rollback is flagged, one retired by
       core 1 during the abort, the stop running without a gap from the report into
       ``escalated_q``, split mode with the other context escalating, and a second error in the
       cycle before, in and after core 0's restart in lockstep.
     - ``system_abort_escalate`` and ``full_journal_error`` pass
   * - Discard held over a waiting close (``srr_journal.sv``)
     - The discard arriving before, in and after the close cycle, a store of the next epoch
       picked in the close cycle, the port squash and the discard starting in the same cycle, an
       in-flight entry at the close, a free in the cycle of the held discard, and the claims of
       stores dropped at the port.
     - ``make unit-journal`` and ``device_second_store`` pass
   * - Newest-entry check of forwarding (``srr_forward.sv``, ``srr_forward_select.sv``)
     - A load held in the match stage across a VP, a discard and a free, a store of the next
       epoch decided in the close cycle, device entries, and both rings holding the same word in
       split mode. No case without an upset gives two newest validated matches.
     - None
   * - Withheld mirrored responses (``srr_lockstep_axi.sv``)
     - B and R timing against the owed queues when the cores agree, a core 1 that skips a write
       with one AXI ID, the squash answers and the hand-over to port 1, and the fill of the
       stagger line after a switch to lockstep.
     - ``lockstep_load_address`` passes
   * - Close-window classing of journal errors, on its own (``srr_journal.sv``,
       ``srr_journal_tags.sv``, ``srr_journal_repair.sv``, ``srr_forward_bank.sv``)
     - A tag check error found in the cycle before the VP, in the VP cycle and during a waiting
       close, a repair read met by a closing store that lands before, with and after the read,
       a load of the next epoch reading a closing entry, an open read requested in the cycle
       after the VP, a second VP while the close waits, and the hold of the single match stage
       in split mode while the other ring rolls back. Together with the next change it forms
       the loop of R27.
     - ``close_window_error``, ``tag_repair_top`` and ``campaign_ci`` pass on the change
   * - VP held off by an open tag that fails its check, and ``a_one_open_per_word`` left to
       entries whose tag code holds, on their own (``srr_journal.sv``,
       ``srr_journal_checker.sv``)
     - An upset first checked in the cycle of a pending trigger, in the close window and while
       another rollback has just started, a store whose intake compare meets the flipped tag and
       two open matches (it is dropped at the select stage by the discard two cycles after the
       upset), and the assertion without an upset, where every tag holds its code and the check
       is unchanged. Together with the previous change it forms the loop of R27.
     - ``campaign_ci``, ``tag_repair_top`` and ``close_window_error`` pass on the change
   * - Closing bit of the tag array taken from the pending validate alone, the fix of R27
       (``srr_journal.sv``, ``srr_journal_tags.sv``)
     - An open tag first failing in the VP cycle with the validate taken at once and with it held
       pending, in the cycle after the VP, in the close cycle and in a second VP while the close
       waits. In the VP cycle the closing bit is low in both cases, so the failing tag holds the
       VP off and no signal of the VP cycle feeds the closing bit. From the cycle after the VP the
       entry is validated or the closing bit is high, so the error is classed validated and
       repaired. A discard that meets the close is held until the ring has no closing entry left.
       Forwarding already took its closing bit from the pending validate, and an open read granted
       in the VP cycle is held off by the load table's open request.
     - ``make unit-journal`` passes (3 upsets in the VP cycle held the VP off, 2 in the close
       window repaired 1 and escalated 1). ``tag_open_vp`` passes in its four variants.
       ``make elab`` finds no loop at JournalDepth 128 and 32, and ``make formal-journal``
       passes.
   * - Frees released after a failed tag repair, the fix of R28 (``srr_journal.sv``,
       ``srr_journal_repair.sv``)
     - Two word-address bits of a validated entry flipped with 6 or 7 writes outstanding and
       AWREADY held low, in lockstep and split mode. The frees are held in the decode cycle and
       released from the next cycle, in which the repair is failed, one cycle before the report
       reaches the sequencer. An entry freed by a B after the release clears its written bit, and
       its report is already registered. The failed repair stays busy, so the ring takes no request
       after the escalation, and in split mode the other ring's frees are never held.
     - ``tag_repair_fail`` (new) passes in both modes: escalation with cause 7, uncorrectable, with
       the flipped address in ERR_ADDR, no AW after the flag and as many B as AW and last W
       handshakes. ``close_window_error`` passes, its double tag upsets in split mode included, and
       ``make unit-journal`` passes.
   * - Parity inputs flagged during a rollback, ERR_ADDR 0 for a parity error
       (``srr_commit_if.sv``, sequencer)
     - A pulse and a held input during the abort (logged, not counted, the drain stopped in each
       cycle), during the restore before the commit records are released (the beats start again
       and the retry count grows), across the lockstep stagger line at the abort, a parity error
       and a commit mismatch in one cycle (the mismatch is logged with its PC), and a held input in
       every other state of the context, which found R29. The known failure ``parity_stuck`` was
       not analysed further.
     - ``make unit-sequencer`` passes. ``parity_stuck`` fails as its known-failure line says,
       and ``parity_drain_wait`` fails on R29.
   * - Ranking of the two checkpoint files' reports in lockstep, the fix of R26
       (``srr_checkpoint.sv``)
     - A log-slot double error in file 1 with a corrected error in file 0, the reverse, a
       log-slot double error in both files, a checkpoint double error against a log-slot double
       error, and a restore of file 0, during which file 1 is not scrubbed. A corrected error that
       loses the ranking is still written back.
     - ``make unit-checkpoint`` passes, ``test_scrub_pair`` included.
   * - VP held off by an open tag that fails its check (``tag_open_vp``), and two open entries of
       one word after a store lands beside a flipped open tag (``tag_open_land``,
       ``srr_journal_checker.sv``)
     - A failing open tag in a ring with a merge error, a state error or an uncorrectable repair
       report in the same cycle, which outrank it while it stays reported, a store that coalesces
       into the flipped entry and ends the report, and a load in the two-open-entry window. The
       load waits in the match stage while the flipped tag fails and is dropped by the discard. A
       store that ends the report early writes the entry's own word back, so no lookup meets two
       open entries of one word, and ``a_one_open_match`` of the forwarding checker is not reached
       by this case. The journal checker leaves out only entries whose tag code fails, which needs
       an upset.
     - ``tag_open_land`` passes in its four variants, with at most 2 open entries of the word
       before the rollback. ``tag_open_vp`` passes in its four variants, and ``make unit-journal``
       passes.
   * - Classing of ECC and tag errors in closing entries as validated data (tag check, repair,
       load and drain decoders)
     - A load read granted in the close window, the class taken at the grant against the class
       in the flag cycle (the VP is held off from the read request to the decode), an insert
       decode, which never reads a closing entry after the VP, and the drain, which reads only
       entries below ``start``. A closing store that lands in an entry under repair before, in
       and after the repair read.
     - ``make unit-forward`` passes (421 closes with stores landing, 12 reads of closing entries,
       3 of them upset), and ``make unit-drain`` and ``make unit-journal`` pass.
       ``close_window_error`` passes in its 12 variants.
   * - PC of core 0's record in ERR_ADDR on a commit mismatch (``srr_commit_if.sv``)
     - A flipped PC of core 0 and of core 1, a flipped value of core 1's record, a pair in which
       only core 1's record is valid (the stagger register still holds an older PC of core 0,
       which is not taken) and one in which only core 0's record is valid, a parity error in the
       cycle of the mismatch, which the mismatch outranks, and self-test, in which no mismatch is
       reported.
     - ``commit_mismatch`` and ``commit_valid_mismatch`` (new) pass
   * - Split of the journal into ``srr_journal_insert.sv``, ``srr_journal_status.sv`` and
       ``srr_journal_tag_reduce.sv``, and of the counters into ``srr_apb_counters.sv``
     - Ports, widths, resets and enables of the moved flops, and the bound checkers that now reach
       into ``u_insert``. The journal of the last reviewed version and the split one, each at
       depths 32 and 128, were driven with the same random stimulus: stores through a port model
       that reserves space, loads, drain reads and frees within the validated count, validates,
       discards, mode changes with empty rings, self-test words, one and two flipped bits in the
       tags of both arrays at once, and resets in mid-traffic. The register blocks were driven
       with random APB transfers to the whole map and random events. Every output was compared in
       every cycle, the old per-ring closing output through the mode.
     - No output differed in 3,000,000 journal cycles at depth 32 and 600,000 at depth 128, or in
       900,000 register-block cycles. Each of two one-line changes to the split journal and one
       to the counters module was found within 3,100 cycles. ``make unit-regmap`` passes
   * - Per-bank closing bit (``srr_journal.sv``, ``srr_journal_tags.sv``,
       ``srr_journal_tag_reduce.sv``, ``srr_forward.sv``)
     - The bit of a bank in both modes against the ring bit that each user took before. Forwarding
       took the mode from the register block and now takes the journal's registered copy, which
       differs only in the cycle after a mode change, when no validate can be pending because the
       journal is empty in the configuration window.
     - Part of the journal comparison above
   * - Drain left running on the errors of a context that does not run, the fix of R29
       (``srr_sequencer.sv``, ``srr_sequencer_context.sv``)
     - A parity input pulsed and held in each state of a context: halting for the handshake
       (rolls back and stops the drain), in the drain VP cycle (the error wins, no VP), waiting
       for the drain, drained, in the cycle of RESUME and in the first restore cycle after it, in
       split mode with the other context running or halting, and for context 1 halted in
       lockstep. A double error in validated data while the context waits for its drain still
       stops the drain through the escalation term.
     - ``parity_drain_wait`` passes. ``make unit-sequencer`` passes
   * - Drain wait for owed responses, the fix of R31 (``srr_sequencer.sv``,
       ``srr_sequencer_context.sv``, ``srr_core_port.sv``, ``srr_lockstep_axi.sv``,
       ``srr_top.sv``)
     - Both cases of R31 with the cores holding BREADY until the abort of the drain wait. A
       parity error, an AXI mismatch and a drain SLVERR during the wait (logged only, the drain
       runs on), an escalation during the wait (abort and squash go on without a gap), and an
       error in the drain VP cycle (no VP in an error cycle). In lockstep core 1 halting two
       cycles after core 0, its last mirrored B arriving after the drain VP, a beat held toward
       core 1 when the squash starts, and a B still in the stagger line then (ignored, core 1 is
       answered once from its owed list). The squash of the wait passes to that of the drained
       state without a gap. RESUME from lockstep to lockstep, lockstep to split and split to
       lockstep. The answered flags are ANDs of flops into the state logic, so they add no long
       path and no loop. The review also found that a core holding a ready low until its restart
       now keeps the handshake from completing, and that a core that issues a request while
       drained can lose its answer at a mode change. Both are now written in the interface
       specification
     - The 74 top-level runs of that time on the fix: 68 passed, and the six others passed once
       the reference model no longer timed the abort of a drain wait as a rollback. A private test
       of 12 handshakes that alternate the modes with BREADY held fails on the old RTL on three
       seeds and passes on the fix. ``make unit-sequencer``, ``make unit-coreside``, ``make elab-layout`` and the Verilator
       lint with the checkers pass
   * - Copies of CTRL.MODE and INTERVAL in the sequencer, and its VP and escalation decision
       taken from the error merge's own reductions (``srr_sequencer.sv``,
       ``srr_sequencer_context.sv``, ``srr_sequencer_error_merge.sv``)
     - Every output of the sequencer in the cycle after a CTRL write, in both directions and
       before the first START, with the contexts halted, drained or escalated. START or RESUME
       after a write, with back-to-back APB transfers and a transfer in the first cycle after
       reset (the register block needs two cycles or more from a write to the next command). A
       first version also copied RETRY_LIMIT, which applies a write one cycle late, against the
       Retry limit section, and gave the copies no reset. Both were changed before landing.
       The drain stop now takes only the late trap request of a context, because every other
       escalation request comes with an error of a context that is not stopped
     - ``test_retry_limit_write`` of ``make unit-sequencer`` fails on the first version and
       passes now. Yosys ``equiv_simple`` and ``equiv_induct`` prove the sequencer equal, signal
       by signal, to the previous RTL given the same mode and interval copies.
       ``make formal-recovery`` and ``make unit-sequencer`` pass
   * - Report of a closing tag that a store rewrites before its repair, the hold of insert
       landings while the note waits, and the end of an open tag report inside the abort
       (``srr_journal_repair.sv``, ``srr_journal.sv``, ``srr_journal_checker.sv``, Retry limit
       section)
     - A landing in a failing closing entry while the repair reads, captures or decodes another
       entry, in the cycle it starts on a lower entry, and while its last outcome waits. A landing
       in the entry that the repair starts on in that cycle is not noted, and the repair decodes
       the landed word. A note taken in the cycle of an uncorrectable decode is never reported, but
       the hold ends when the repair fails and the closing stores land. While a note waits, the
       repair read is granted ahead of every other bank source, the decode ends because nothing
       lands, and a waiting outcome is outranked only by a state error, a merge error of one cycle
       or an open tag error of its ring. The noted ring has no open entry until stores land again.
       In split mode an open tag error of the other ring ends with its discard, which no close
       holds back because that ring has open entries. The epoch close, a VP and a drain request can
       wait on the note for a few cycles, and the note waits on none of them. Also a discard asked
       for around the landing (it waits for the close and takes nothing of the closing epoch), two
       closing entries whose stores land one after the other, a full ring with the drain stopped, a
       reset while the note waits, and a load of a word whose store is held, which takes the
       store's bytes from the in-flight table because the table frees an entry only when it lands.
     - ``make unit-journal DEPTHS="128 32"`` passes with seed 1, and depth 128 with seed 2, with
       the journal checker bound. The new ``rewrite_case`` runs seven cases: split mode on ring 1
       with one and with two closing entries, a discard asked for in the 9 cycles from the
       upsets, two closing entries in lockstep, an uncorrectable validated entry, all claims of
       the ring taken, and a reset while the note waits. Each gives one corrected report per
       entry with its own address (only the escalation when the repair fails), and the second
       store waits 5 cycles. ``tag_rewrite_close`` passes. The journal proofs were not run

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
   * - ``make unit-tagselftest``
     - Pass at depths 128 and 32, 8 runs each, 6,276 busy cycles at 128 entries and 1,572 at 32
       from the start pulse.
   * - ``make selftest-coverage``
     - 186,068 of 191,234 stuck-at faults detected (97.30%): journal decoders 97.72%, checkpoint
       decoders 97.85%, commit comparator 99.16%, AXI request compare 96.99%, tag checker 98.90%
       (counted for 128 entries), tag error reduction 72.70%, word-address cones of the
       reduction 95.69%. The last run took 31 minutes on a heavily loaded shared machine.
   * - ``make top-test``
     - 54 of the 56 runs pass. ``landing_rollback`` (lockstep variants, case not reached) and
       ``parity_stuck`` (escalation after 6 errors against a limit of 4) are listed as known
       failures. The worst recovery over these runs is 24 cycles from the error flag to the last
       restart (``make recovery``).
   * - ``make formal``
     - The ten SymbiYosys proofs pass: the core-port FIFO, the memory-port skid buffer, the
       pending-store queue, the ring counters and the recovery bound (abc pdr, unbounded), word
       ownership in the journal (smtbmc, bounded at 13 cycles per mode and at 16 cycles for a
       wrapped split ring with one store port) and drain order against a model of the journal
       (btormc, bounded at 13 cycles in lockstep and 14 in split mode). The five cover tasks
       reach every cover within their depth. The concurrent SVA forms of the queue, ring and
       drain proofs pass on random stimulus in Verilator.
   * - ``make coverage``
     - 97.7% of the RTL lines (2,744 of 2,809) and 96.3% of its branches (1,929 of 2,003),
       merged from the top-level runs. Every cover point of the test plan is hit: an error in
       the cycle of a VP 13 times, an error during a restore 15 times, a full journal while
       memory stalls 7,620 cycles, a load with bytes from both epochs 259 times and SLVERR
       during the drain 9 times.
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
     - Pass. Every case now runs ``matmul`` (``list`` on core 1 in split mode) instead of
       ``sort``, so the seven cases take about 810,000 cycles. The lockstep cases on core 1 at
       2, 9, 15 (last beat) and 16 cycles after beat 0 take 22, 22, 22 and 24 cycles from the
       latest flag to the last restart, core 0 at 15 cycles takes 22, and the split cases at 2
       and 15 cycles take 20.
   * - ``device_second_store``
     - The lockstep case passes with one recovery of 24 cycles. The split case hangs until the
       bench watchdog: the rollback's discard met an epoch close that waited for a landing store
       and was dropped, so the claim of the squashed second device store stayed and the next
       device load waited for an empty ring forever. The journal now applies such a discard
       after the close. The run has not been repeated on the fix and stays a known failure.
   * - ``drain_device_pending``
     - The drain with the device load waiting completes. After the switch to lockstep, core 1
       still holds its split-mode program, traps at the restored PC and escalates the block
       through the AXI request compare (cause 12), so it then sees the mirror of core 0's B.
       This is a testbench fault. Listed as a known failure.
   * - ``drain_switch_error``
     - Pass. Lockstep to split and back under traffic with a parity error in two handshakes.
       It failed for a while on a reference-model fault: memory writes carry one AXI ID, and
       the model gave a burst of ring 1 to ring 0 when both rings held the same words. The model
       now prefers a ring whose validated entries cover the whole burst.
   * - ``device_behind_store``, ``drain_behind_store``
     - Pass in lockstep and split mode. Each of the 12 device reads of ``t_devload`` reaches
       memory 7 to 9 cycles after the B of the store right before it, and STATUS.DRAINED first
       reads 1 8 to 10 cycles after the B of a store that was taken 1 or 3 cycles before the
       DRAIN write.
   * - ``landing_rollback``
     - Known failure, see the README. The split variants pass.
   * - ``parity_stuck``
     - Known failure, see the README. With the count rule of R22 the escalation flag comes 7
       cycles after the first error flag with RETRY_LIMIT 3 in lockstep (cycles 398 and 405), 5
       in split mode (6229 and 6234), and at the first flag with RETRY_LIMIT 0, as the Retry
       limit section gives for cores that halt one cycle after abort. The test's two timing
       checks still expect the flag RETRY_LIMIT cycles after the first. No core restarts and no
       write issues after the flag.
   * - ``split_rollback_drain``
     - Pass. The check of a drained write now applies only when the reference model holds
       validated entries of the other ring at the flag, and counts AW handshakes in that ring's
       program window. In both directions 3 of 5 recoveries had 17 to 51 such entries and
       drained 4 or 5 writes; the 2 that failed before had none.
   * - ``containment_ecc``
     - Pass. Two data bits of a validated entry 12 or more entries behind the drain head are
       flipped with 6 to 8 writes outstanding, in lockstep and split mode, once with random
       backpressure and once with AWREADY held low across the flag. Each escalates with cause 6,
       validated and uncorrectable, and the entry's address. No AW is presented after the
       escalation flag (the cycle before the reset request), every AW has its last W beat and its
       B, and both cores stay halted. Before the memory port's hold of queued AWs was merged, the
       split variant with AWREADY low sent a queued AW back to back after the flag and the W beats
       of a write with no AW.
   * - ``tag_repair_top``
     - Pass. One word-address bit of the tag of an entry that the block holds validated is
       flipped three times per run, in lockstep and split mode, once while loads of the word
       run and once 2 cycles before the B response of the entry's write, after which the entry
       is freed and reallocated. Each upset is counted in CNT_CORRECTED and logged with cause 7,
       validated, and the entry's address, with no rollback, and memory ends equal to the golden
       state. An earlier version of the test flipped entries that the reference model held
       validated while the block had not yet validated them; those rolled back with cause 7 as
       open data, which row R18 has since changed.
   * - ``system_abort_escalate``
     - Pass. A parity error is raised 1 to 4 records ahead of a CSR write while the drain is
       busy. Where the CSR record is presented before its core halts, the rollback escalates
       with cause 12 and no AW is presented after the escalation flag, the cycle after that
       record (7 of 8 cases). In split mode with the parity 3 records ahead, the core halts
       before the CSR write and the rollback completes.
   * - ``close_window_error``
     - Pass. Single and double ECC upsets in the newest landed entry of the closing epoch, 1 and
       2 cycles after the VP, are corrected (CNT_CORRECTED, cause 5 validated, no rollback,
       golden memory) or escalate (cause 6 validated, no AW after the flag). In split mode the
       upset 1 cycle after the VP hits an entry that the block has not yet validated.

The review of the later changes (rows from R26 on) made these runs of its own. Before the fix of
R26, ``make unit-drain``, ``make unit-journal`` and ``make unit-checkpoint`` passed, and the
separate run of the case ``test_scrub_pair`` failed on R26. That case is now part of
``make unit-checkpoint``, which passes with the fix. The top-level runs ``containment_ecc``,
``device_second_store``, ``system_abort_escalate``, ``close_window_error``,
``full_journal_error`` and ``lockstep_load_address`` pass. ``close_window_error``,
``tag_repair_top`` and ``campaign_ci`` pass on the close-window change and on the open-tag change,
each on its own. ``scripts/elab_check.sh`` passes on each of those two changes at JournalDepth 32
and fails on their merge (R27).

The review of the changes from R29 on made these runs of its own, on RTL equal to that of the merge
of the gate-level checks. ``make unit-journal`` (depth 128), ``make unit-checkpoint``, ``make
unit-sequencer``, ``make unit-forward`` and ``make unit-drain`` pass, and so do ``make elab`` at
both depths, ``make formal-journal`` and ``make formal-recovery``. The top-level bench was compiled
with its C++ at ``-O0`` instead of ``-Os`` to shorten the build on a shared machine, which changes
the speed of a run and not its result. On it ``tag_repair_fail``, ``tag_open_land``, ``tag_open_vp``
and ``close_window_error`` pass, ``parity_stuck`` fails as its known-failure line says, and
``parity_drain_wait`` fails on R29. A first ``tag_open_vp`` run stopped at the 900-second limit of
the test-list runs at ``-O0`` and was run again without it. Not run for these rows: ``make
top-test`` as a whole, ``retry_limit``, ``restore_restart``, ``tag_repair_top``, ``containment_ecc``
and ``campaign_ci`` (stopped or not started for lack of time at ``-O0``), ``make campaign``, the
other five proofs of ``make formal``, ``make coverage``, ``make mutants`` and ``make synth``.

The review of the changes from R30 on made these runs of its own, on the RTL of the merge of the
unit dies sized at 25% utilization. ``make unit-sequencer`` and ``make unit-regmap`` pass. The
comparison of each split module with the module it replaced was built outside the repository from
the files of both versions, and its results are given under `Changes without a finding`_. A
private copy of the sequencer bench with two added cases failed on R30. On the top-level bench
``commit_mismatch``, ``commit_valid_mismatch``, ``abort_stagger_parity``, ``retry_limit``,
``system_abort_escalate`` and ``restore_restart`` pass. ``abort_log_first`` fails on R30 in its
cases 1 and 3 cycles after the mismatch (ERR_INFO cause 3, ERR_ADDR 0) and passes in the last
cycle of the abort. ``parity_stuck`` and ``parity_drain_wait`` fail on their testbench, as their
known-failure lines say. Not run for these rows: ``make top-test`` as a whole, ``make
unit-journal``, ``make campaign``, ``make formal``, ``make coverage``, ``make mutants`` and
``make synth``.

``make pnr`` has not been run for this table.
