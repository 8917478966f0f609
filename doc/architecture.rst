Sioule-RRU architecture
=======================

Sioule-RRU sits between the data ports of two RV32IM cores and memory. Each store a core issues
is written into a store journal and reaches memory only after the epoch that holds it has been
validated. The register writes that the cores report on their commit ports go into a
double-buffered register checkpoint. When a unit detects an error, the sequencer discards the open
epoch, streams the checkpoint back into the cores and restarts them at the last validation point
(VP). What you see at the ports is specified in the interface specification and what you see in
the registers in the register description, which take precedence where they differ from this
document. The known differences are listed at the end of this document.

The block runs on one clock (96 MHz, 10.4 ns) and one active-low reset, whose release is
synchronized by ``srr_reset_sync``. There is no clock-domain crossing.

Block diagram
-------------

::

                +-------------+   +-------------+     +---------------+     +--------------+
 core 0 AXI <-->|             |<->| core port 0 |---->|               |---->|              |
                | lockstep    |   +-------------+     | store journal |     | drain engine |
 core 1 AXI <-->| AXI mirror  |<->| core port 1 |---->| tags in flops |     +--------------+
                | and compare |   +-------------+     | 2 SRAM banks  |            |
                +-------------+          ^            +---------------+            v
                       |                 | answers       |         ^       +-------------+
                       | store records   |      lookups  v         | reads | memory port |<-> memory
                       v                 |        +-----------------+      | AXI master  |
 commit, parity  +------------------+    +--------| load forwarding |<---->|             |
 of both cores ->| commit interface |             +-----------------+ AR/R +-------------+
                 +------------------+
                       | aligned records
                       v
                 +------------------+   beats, restart    +---------------+
                 | checkpoint files |-------------------->| restore ports |--> cores
                 +------------------+                     +---------------+
                       ^ VP, discard, restore                     ^ abort, halt
                       |                                          |
                 +--------------------+---------------------------+
                 | recovery sequencer |<-- error reports of the units
                 |                    |--> reset_request_o
                 +--------------------+
                       ^ configuration, commands, status, events
                       v
 APB <---------->+--------------------+
                 | registers          |--> irq_o
                 +--------------------+

Units
-----

.. list-table:: Units and their files
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Files
     - What it does
   * - Lockstep AXI
     - ``srr_lockstep_axi.sv``
     - Routes the cores to their ports. In lockstep it mirrors port 0's responses to core 1 two
       cycles late, compares core 1's requests with core 0's delayed requests, pushes core 1's
       store handshakes to its pending-store queue and confirms device reads.
   * - Core ports
     - ``srr_core_port.sv``, ``srr_core_port_fifo.sv``, ``srr_device_replay.sv``
     - AXI4 slave per core. One request per cycle into a 4-entry in-order queue, B at acceptance,
       bursts and transfers wider than 32 bits answered SLVERR, store reservations, load answers
       in order, and answers with no side effect while squashed. The sequencer squashes a port
       while its context is halted, drained or escalated. The port also holds stores behind an
       open device store and keeps the device replay entry of its context.
   * - Commit interface
     - ``srr_commit_if.sv``, ``srr_commit_pending_queue.sv``
     - Registers the commit records, delays core 0's by the 2-cycle stagger in lockstep, compares
       the aligned records and checks each store commit against an 8-entry pending-store queue.
   * - Store journal
     - ``srr_journal.sv``, ``srr_journal_insert.sv``, ``srr_journal_status.sv``,
       ``srr_journal_tags.sv``, ``srr_journal_ring.sv``, ``srr_journal_inflight.sv``,
       ``srr_journal_bank.sv``, ``srr_journal_repair.sv``, ``srr_tag_selftest.sv``
     - 128 tag entries in flops, two data banks, the request pipeline with its two-stage match,
       the in-flight store table, ring pointers, flash validate and discard, tag check and tag
       repair, the state cross-check, the bank arbiters and the tag checker self-test.
       ``srr_journal.sv`` holds the intake, the match stage, the epoch close and the write stage,
       ``srr_journal_insert.sv`` the coalesce or allocate decision and the select, read and merge
       stages, and ``srr_journal_status.sv`` the error ranking and the status toward the
       sequencer.
   * - Load forwarding
     - ``srr_forward.sv``, ``srr_forward_select.sv``, ``srr_forward_bank.sv``,
       ``srr_forward_memory.sv``
     - Per-lane source selection, journal reads and decode, memory reads, the wait on older
       validated entries, the slot hold and answers in dispatch order.
   * - Drain engine
     - ``srr_drain.sv``, ``srr_drain_lane.sv``
     - Reads validated entries in ring order, decodes and corrects them, packs INCR bursts of up
       to 4 beats, keeps up to 8 writes outstanding and frees entries on B.
   * - Memory port
     - ``srr_mem_port.sv``, ``srr_mem_port_skid.sv``
     - Joins the drain's AW/W/B and forwarding's AR/R into one AXI4 master, with a register slice
       on each channel. Holds back a queued AW and its beats after an escalation.
   * - Register checkpoint
     - ``srr_checkpoint.sv``, ``srr_checkpoint_file.sv``, ``srr_checkpoint_stream.sv``
     - Per core a file of 32 words with two Hsiao (39,32) slots each, the VP flip, a scrubber and
       the restore streamer.
   * - Recovery sequencer
     - ``srr_sequencer.sv``, ``srr_sequencer_context.sv``, ``srr_sequencer_error_merge.sv``
     - Per context the epoch state machine, VP triggers and conditions, the deferral hold, the
       trap window, rollback, retry limit, escalation and the drain handshake.
   * - Registers
     - ``srr_apb_regs.sv``, ``srr_apb_counters.sv``, ``srr_apb_counter.sv``
     - APB4 slave with configuration, commands, status, error log, interrupts and counters.
   * - Shared pieces
     - ``srr_pkg.sv``, ``srr_hsiao_pkg.sv``, ``srr_hsiao_enc.sv``, ``srr_hsiao_dec.sv``,
       ``srr_ram_1p.sv``, ``srr_clock_gate.sv``, ``srr_reset_sync.sv``,
       ``srr_ready_after_reset.sv``
     - Types and sizes, the generated H matrices, the (75,67) and (39,32) codes, the RAM,
       clock-gate and reset wrappers, and the flop that raises the core ports, the forwarding
       lookup and the forwarding R channel one edge after reset.

The concurrent assertions of each unit are placed in ``rtl/sva/srr_<unit>_checker.sv`` and bound
by ``rtl/sva/srr_<unit>_bind.sv``. ``rtl/srr.f`` and ``rtl/sva/srr_sva.f`` list the files.

Modes
-----

The mode comes from CTRL.MODE. Software changes it only through the drain handshake, and the
journal clears its rings when it sees the mode change. The journal and the sequencer act on
registered copies of CTRL.MODE, and the sequencer on one of INTERVAL as well, which keeps the
register block off the sequencer's paths from its reports to the VP. A copy follows the register
one cycle later. The register block takes two cycles or more from a CTRL or INTERVAL write to the
next command, so the copies are current when START or RESUME arrives. The port squash of a
halted, drained or escalated context follows the sequencer's copy as well. In the one cycle in
which the copy differs from CTRL.MODE, every context is halted, drained or escalated, so both
ports are squashed in either mode.

.. list-table:: Lockstep and split mode in the RTL
   :header-rows: 1
   :widths: 24 38 38

   * - Item
     - Lockstep
     - Split
   * - Contexts
     - Context 0 holds both cores
     - Context c holds core c
   * - Core ports
     - Port 0 serves core 0. Core 1 receives port 0's responses two cycles later and its requests
       are compared, not served.
     - Each port serves its core
   * - Journal
     - One ring of 128 entries over both banks
     - Ring c of 64 entries in bank c
   * - Errors checked
     - Commit compare, AXI request compare, both parity inputs, both pending-store queues, ECC,
       tag check, journal state
     - The core's parity input and pending-store queue, ECC, tag check, journal state
   * - Checkpoint
     - File c is written from core c's aligned records and both files flip at the VP. File 0
       restores both cores and is copied into file 1 during the restore.
     - File c is written from and restores core c
   * - Restore port
     - Abort and beats reach both cores in the same cycle. Halt and restart reach core 1 two
       cycles after core 0.
     - Independent
   * - Drain
     - One lane reads both banks and may take two entries per cycle
     - Two lanes, one per bank, served round-robin

While a lockstep context recovers, the mirror first pays core 1 the responses it still owes, and
port 1 then answers core 1 until its restart, so that each core gets answers to the requests it
made. The same happens while the context is halted, drained or escalated, because the sequencer
squashes both ports from the cycle in which its context state (``seq_apb_ctx_state_o``) shows one
of these states until each core's own restart. START and RESUME change the state some 20 cycles
before the restart, so a request taken in the access phase of the command is still answered by
the port of its own core. A request presented in the first cycle after reset is likewise taken
one edge later and answered with no side effect by the port of its own core.

The queues of core 1's owed responses also run while the mirror holds. A mirrored B or R reaches
core 1 only if its ID is that of core 1's oldest owed write or read. A core 1 that leaves core 0's
path, for example after an upset of its PC, can skip a store that core 0 made, and core 0's B
for that store would otherwise reach core 1 in the cycles between the request compare and the
squash.

Journal layout
--------------

Entry s of the journal (slot s, 0 to 127) keeps its tag in flops and its data word in row
``s[6:1]`` of bank ``s[0]``. A ring position maps to a slot with ``srr_ring_slot``.

.. list-table:: Ring position to slot
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - Slot
     - Bank and row
   * - Lockstep
     - position (0 to 127)
     - bank = position mod 2, row = position div 2
   * - Split, ring p
     - ``{position[5:0], p}`` (position 0 to 63)
     - bank p, row = position

.. list-table:: Contents of one entry
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``written``
     - 1
     - The entry holds a store (set when its SRAM write lands)
   * - ``validated``
     - 1
     - The entry belongs to a closed epoch
   * - ``newer_open``, ``newer_validated``
     - 1, 1
     - A newer open or validated entry of the same word exists in the ring
   * - ``word_addr``, ``mask``, ``device``
     - 30, 4, 1
     - Word address, byte mask and device flag
   * - ``parity``
     - 1
     - Even parity over address, mask and device flag
   * - SRAM word
     - 40
     - Data (32) and 8 Hsiao check bits over address, mask, device flag and data, a (75,67) code

Each bank is one ``srr_ram_1p`` of 64 rows by 40 bits, which maps onto the
RM_IHPSG13_1P_64x64_c2_bm_bist macro when ``SRR_USE_MACROS`` is defined. The address, mask,
device and parity flops of an entry are written through ``srr_clock_gate`` when the entry's SRAM
write lands.

Each ring keeps head, start and tail positions, with ``count = tail - head`` and
``validated_count = start - head``. An allocation pointer runs ahead of the tail by the stores that
have chosen a slot and not yet landed. A claim count adds the reservations of accepted stores to
the occupied entries, and the ring reports store space while the claims are below its size. A
coalesced store returns its claim one cycle after its select decision.

Request pipeline
----------------

The journal takes one request per cycle from the two ports, round-robin. Cycle 0 below is the
cycle in which it takes the request from the head of a port queue.

.. list-table:: Request pipeline
   :header-rows: 1
   :widths: 10 16 74

   * - Cycle
     - Stage
     - Action
   * - 0
     - Intake
     - The word address is compared with all written tags of the request's ring, and the
       in-flight store table is searched for the same word. A store takes a free entry of the
       in-flight table here. While the table (4 entries) is full, stores are not taken. The match
       vector is registered. The picked request is written into the lowest free entry in every
       cycle, and only the entry's valid bit waits for the accept, because the accept depends on
       the tag checks and comes late in the cycle.
   * - 1
     - Match
     - A load is handed to forwarding with its match vector and the newest in-flight byte of each
       lane. A store decides: coalesce onto the newest in-flight store of the word (waiting until
       that store's merged word is final), coalesce into the open entry (one-hot select of the
       match vector), or allocate the slot at the ring's allocation pointer (waiting while
       forwarding holds that slot). Device stores always allocate.
   * - 2
     - Select
     - A store that allocates, coalesces onto an in-flight store or covers all bytes of the open
       entry moves on to the write stage. A store that needs the old word requests a read of its
       bank.
   * - 3
     - Read
     - The macro output of the granted read (stores with a read only).
   * - 4
     - Merge
     - The registered code word is decoded and the store bytes are merged over it. An ECC error
       here is reported as an error in open data.
   * - 3 or 5
     - Write
     - The word is Hsiao encoded and written when the bank grants it. At that edge the tag flops
       are set and the in-flight entry is released.

A store therefore lands at the end of cycle 3 at the earliest, or cycle 5 when it merges with an
SRAM word. Until it lands, later requests of the same ring see it in the in-flight table. A store
behind another store of the same word waits in the match stage until that store's merge is final.
The port does not dispatch a store while a load it dispatched earlier is unanswered.

Each bank serves one access per cycle. Its arbiter rotates the priority among four requesters
(forwarding read, drain read, insert read, insert write) after each grant, so none of them waits
more than three cycles for a free bank. A tag repair read goes ahead of all four and leaves the
rotation unchanged. It takes one read per upset, so the drain is never starved, also while the
journal is full. A read's code word leaves the bank two cycles after the grant, with the address,
mask and device fields taken from the tag flops and the data and check bits from the registered
macro output.

Tag repair
~~~~~~~~~~

Each tag holds 7 check bits of the (42,35) Hsiao code next to its word address, mask and device
flag. One encoder in ``srr_journal_tags.sv`` computes them from the fields of a landing insert or
a repair write-back. Every written tag is checked in every cycle by its own encoder, whose output
is compared with the stored check bits, so no correcting decoder sits in any entry. The check of
an entry is an XOR of 16 inputs per check bit followed by a 7-input OR, and feeds the per-bank OR
trees of the error reports. The report of an open entry is registered in the journal's error
stage. A check error in any entry of a ring holds the ring's requests in the same cycle, since the
address compare and the lane selection would use the flipped tag. For an open entry the hold
lasts until the rollback discards it, and the held requests are squashed by that rollback.
``a_lookup_tags_intact`` in ``srr_forward_checker.sv`` checks that no load is handed to
forwarding while an entry of its ring fails its tag check, and ``a_one_open_match`` leaves such
entries out, since a store that lands beside a flipped open tag of its word can make two open
entries of that word until the rollback.

A check error in an open entry is reported as an error in open data in each cycle until the
rollback discards the entry. The journal also counts it as a busy decode of an open entry, which
holds off a VP of the context. The report is registered, so without this a VP in the cycle of the
upset would validate the flipped entry, and a flip of two field bits would then escalate in the
repair instead of rolling back. Because no VP is taken in that cycle, the tag array classes an
entry as closing from the pending validate alone, and the VP does not depend on itself. A check
error in a validated entry, or in an entry of the closing epoch (see `Validation points`_), starts
a repair in ``srr_journal_repair.sv``, one entry at a time, the lowest slot first. R below is the
first cycle in which the flipped tag is visible.

.. list-table:: Tag repair
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - R
     - From here until the write-back the ring takes no request from the ports and hands no load
       to forwarding, because the address compare and the lane selection would use the flipped
       tag. An entry that the drain frees at the end of R is not repaired, since it leaves the
       journal.
   * - R+1
     - The repair reads the entry's bank, ahead of every other requester. From here until the
       write-back the drain's frees of the ring are held.
   * - R+2
     - The macro output and the address, mask and device flops are registered.
   * - R+3
     - The (75,67) code word is decoded. A clean or corrected word writes its address, mask and
       device flag with new check bits back into the tag flops at the end of the cycle, unless
       an insert lands in that cycle, which delays the write by one cycle. An uncorrectable word
       leaves the entry as it is and the repair stops for good.
   * - R+4
     - Requests, lookups and frees resume. The outcome is registered as cause 7 in validated
       data and reaches the sequencer in R+5: corrected with the repaired address, which is
       logged and counted, or uncorrectable with the flopped address, which escalates.

An entry of the closing epoch can still take a landing store during its repair. The repair read
goes ahead of the insert write on the entry's bank, so such a store lands either by the end of R,
before the read, or in R+2 or later, after it. A landing before the read is decoded with the
entry. A landing after the read has written new fields and check bits that the older word's
decode must not overwrite, so the repair then writes nothing back and reports the outcome of its
decode as usual (``a_repair_keeps_landed_fields`` in ``srr_journal_checker.sv``).

Such a store can also land in a failing entry that the repair has not picked, because it is busy
with a lower entry or its last outcome has not been taken. The landing writes correct fields and
check bits, since the store decided before the VP, so the tag check clears and the entry would never
be picked. The repair therefore notes a landing in any repair candidate other than the entry it
holds or picks in that cycle, with the landed word address. When it is next idle with no outcome
waiting, it loads the note into its outcome register as a corrected cause 7 instead of starting a
new repair. While the note waits, the write stage requests no bank, so no second landing can
overwrite it. The hold ends when the repair is next idle, after at most one repair and the report of
its outcome, and it only delays the close of the epoch. ``a_rewrite_reported`` in
``srr_journal_checker.sv`` checks that every landing over a failing tag of validated data is
followed by a corrected report of its word.

A corrected outcome waits behind every other error report of the ring, and an uncorrectable one
only behind a journal state error. While a free waits, the drain sets BREADY low, so at most one
free per ring is pending. Because a repaired entry stays written, and validated or in the
closing epoch, until its write-back, the entry cannot be freed and reallocated under it.
Assertions in ``srr_journal_checker.sv`` check this (``a_repair_keeps_allocation``,
``a_repair_writes_own_allocation``), together with the held frees, lookups and intake. A repair
whose decode is uncorrectable stays failed until reset and writes nothing, so it releases the
frees of its ring. Otherwise BREADY would stay low after the escalation, and writes that memory
had accepted would never complete. Reads that
forwarding or the drain already had in flight use the flopped fields too, and their decoders
correct one flipped field bit as a single error in validated data or report two as a double
error, which escalates as the repair does. Flipped check bits do not reach those decoders.

Load forwarding
---------------

Forwarding accepts one load per cycle from the match stage (cycle L below) and keeps up to two
loads per core in its load table.

.. list-table:: Forwarding pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - L
     - Each needed lane picks its source: in-flight bytes, else the open entry, else the newest
       validated entry if its mask has the lane, else memory. The open entry's slot and mask come
       with the load from the journal's match stage, which selects them for its stores anyway.
       The newest validated entry is selected here with the live tags. The chosen slots are
       recorded and held. A memory read can be issued at once when no older validated
       entry matches.
   * - L+1
     - The read requests are presented to the banks, one per bank per cycle.
   * - L+3
     - The code word arrives and is decoded. An error is classed as validated when the entry's
       validated bit was set at the grant, or its ring's validate was pending then.
   * - L+4
     - The corrected word is registered and merged into the load's word. A complete load
       answers.
   * - L+5
     - The answer reaches the port.

.. list-table:: Lookup to answer, shortest (forwarding unit test)
   :header-rows: 1
   :widths: 60 40

   * - Sources
     - Cycles
   * - In-flight bytes only
     - 2
   * - One journal read, or two reads in different banks
     - 5
   * - Two reads in the same bank
     - 6
   * - Memory
     - R arrival at forwarding + 1 (4 with memory answering in 2)

A lane that would come from memory while an older validated entry of the word still holds that byte
makes the load wait. Because entries drain in ring order, the load records the ring's validated
count at the lookup and counts it down by the entries the ring frees, read from the movement of its
head. It reads memory once the count reaches zero, which is when every entry validated at the
lookup, the older entry among them, has drained. This can wait longer than the older entry alone
needs, and it holds no slot. Device loads take all lanes from memory with AxCACHE 0, and their reads
are issued only when the sequencer releases them at the port. Forwarding reports a decode as busy
for the sequencer from the read request of an open entry until its decode.

The ``newer_validated`` flags that pick the newest validated entry carry no code. An upset that
clears the flag of an older entry would leave two candidates, and the OR of their masks and slot
numbers would read a wrong or older entry with no error. ``srr_forward_select`` therefore checks
at every lookup that at most one validated match has the flag clear. More than one is reported
in L+1 as a journal state error (cause 9) with the word address, which escalates. The squash of
the escalation reaches the load table in L+2, ahead of the earliest answer in L+5. No candidate
at all is not reported. It is harmless, because the lanes then wait for every entry validated at
the lookup and read memory, and it occurs without an upset when a load waits in the match stage
during a tag repair while the ring is validated, since its match vector does not include the
entry that landed in the meantime. ``newer_open`` is not read by forwarding. An upset in it takes
effect at the next VP, which copies it into ``newer_validated``, and a cleared flag is then
caught by the same check at the first lookup of the word.

``srr_forward_memory`` marks each device read in its per-core response queue. When it loads a
device read into its AR register it reports the issue and the word address to the core's replay
entry, and it hands the response of that read to the entry as well, whether or not the load was
squashed in the meantime. The load table still drops the response of a squashed load.

Drain engine
------------

Each lane follows its ring from the head. It requests entries below ``start`` only, and while its
8-beat buffer has room. In lockstep the lane requests both banks in one cycle when two entries are
waiting. G below is the cycle of a read grant.

.. list-table:: Drain pipeline
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - G
     - The bank grants the read. The entry's address and device flag are registered from the tags.
   * - G+1
     - The burst is planned from the tags: the entry continues the open run when it is a normal
       entry at the next word address in the same 4 KiB page and the run has fewer than 4 beats.
   * - G+2
     - The code word is decoded and the corrected beat is written into the buffer. A single error
       is reported as corrected. A double error stops all further AWs (containment). A beat
       whose address or device flag the decoder corrected ends the burst.
   * - G+3
     - A transaction whose beats are all decoded may issue. A device entry issues alone and only
       with no write outstanding, and nothing issues while it is outstanding. The AW leaves the
       drain one cycle later and the memory port one cycle after that.

W beats follow in AW order from the buffer. Up to 8 transactions are outstanding on ID 0. Each B
frees the transaction's entries at the head of its ring one cycle later, and SLVERR or DECERR is
reported with the transaction's address. In split mode the two lanes are served round-robin.

With sequential addresses, 20 cycles of write latency and 8 writes outstanding, the drain unit
test measured 0.988 beats per cycle in lockstep and 0.995 in split mode (``make unit-drain``).

Register checkpoint
-------------------

Each word of a file has two slots, a select bit naming the checkpoint slot, and a dirty bit. A
valid aligned commit writes ``rd_value`` into the log slot of word ``rd`` and ``next_pc`` into the
log slot of word 0, and sets their dirty bits. At a VP each word that is dirty or written in that
cycle flips its select bit, and dirty clears, winning over the set of the same cycle. A discard
clears dirty. A boot writes zeros and the boot address into the checkpoint slots.

The restore streamer reads two checkpoint words per cycle. P below is the cycle of the restore
pulse from the sequencer.

.. list-table:: Restore stream
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Action
   * - P+1
     - Words 0 and 1 are read from the slots that the select bits name.
   * - P+2
     - The words are registered and decoded. Single errors are corrected and written back. In
       lockstep the words are also written into file 1's checkpoint slots, which is how file 1
       becomes a copy of file 0.
   * - P+3 to P+18
     - Beats 0 to 15 (beat k carries words 2k and 2k+1, word 0 is the PC)
   * - P+19
     - Restart of core 0 (split: core c) with the checkpoint PC
   * - P+21
     - Restart of core 1 in lockstep

While no restore runs, a scrubber reads one slot per cycle. It corrects single errors in place,
escalates on a double error in a checkpoint slot and rolls back on a double error in a dirty log
slot. A double error in the restore stream escalates.

The scrubber classes a slot by the select and dirty bits of its decode cycle, and its report
reaches the sequencer one cycle later. A VP in the decode cycle of a dirty log slot would flip
the word onto that slot, so a double error there would roll back to a checkpoint that holds it,
and the restore would then escalate. The stream therefore registers a mark with each scrub read
of a dirty log slot that no commit overwrites in that cycle, and in the decode cycle it raises
``scrub_log_busy_o`` when the mark is set and the word decodes as a double error.
``srr_checkpoint`` ORs the signals of the context's files into ``checkpoint_seq_scrub_busy_o``,
and the sequencer treats it like a busy open decode. In the next cycle the report itself blocks
the VP, so the VP waits one cycle, and only when such an error is found. In lockstep the
reports of the two files are merged into one, ranked as the stream ranks its two words: a double
error in checkpoint data first, then a double error in a log slot, then a corrected error. The
corrected error of the other file is then not reported in that cycle, but its correction is still
written back. The verdict is part of
the signal because in lockstep both files of the context are scrubbed at positions that drift
apart with every restore, and an unqualified mark of the two files could then hold off every VP
while most words are dirty. The price is that the scrub decoder now sits in front of the VP
logic. A VP in the read cycle comes before the error flag, so the slot is then checkpoint data
and a double error found in it escalates.

Recovery sequencer
------------------

Validation points
~~~~~~~~~~~~~~~~~

A context takes a VP in a cycle in which a trigger is pending and all conditions hold. Its
``seq_journal_validate_o`` and checkpoint VP pulse in that cycle and take effect at its closing
edge. The checkpoint flips, so the next PC of the last commit becomes the restart PC. In the
journal the open entries of the ring become validated and ``start`` moves to ``tail`` at the same
edge, or later if stores of the closing epoch are still in the insert pipeline (see below).

The triggers are:

* the interval count reaching INTERVAL, counting this cycle's commit,
* the ring at or above the watermark with an open epoch,
* a device load at the head of a port queue that its replay entry does not answer,
* an accepted device store whose epoch is still open,
* a trap or SYSTEM commit, or one seen earlier in the open epoch,
* a drain request, once the cores have been halted for 4 cycles,
* COMMAND.FORCE_VP.

The conditions are:

* no store of the context in the core-port queues or in the journal's match stage,
* no decode of an open entry busy in the journal or forwarding, and no open tag failing its check,
* no double error decoded by the scrubber in a dirty log slot of the context,
* the pending-store queues empty after this cycle's pop,
* no error report of the context and no escalation in this cycle.

Stores of the context may still be in the select or write stage at the VP. They have made their
coalesce or allocate decision, and none reads the SRAM, so they land within a few cycles. The
journal keeps the validate as pending for the ring until its in-flight table is empty, then
validates the ring in the cycle after the last of those stores lands. While the validate is
pending, the intake takes no store of that ring, so a store of the next epoch can neither
coalesce into an entry of the closing epoch nor land in the closing range. A discard that arrives
while the validate is pending is applied in the cycle after the validate. The ring then holds no
entry of the discarded epoch, but the claims of its stores that the squashed ports dropped before
the intake must still be returned, or the ring never counts as empty and a device load of the
context waits forever. The close waits only on the landing of decided stores, which takes 1 to 2
cycles with the bank free.

The close window occurs in lockstep as well. A store that port 0 accepts in cycle T is in the
match stage in T+2, in the select stage in T+3 and in the write stage in T+4. Core 1 makes the
same store in T+2, and both commit records of the store reach the aligned stream in T+4, so the
pending-store queues hold it until T+4 and the earliest VP that includes it is taken in T+4. With
a trigger pending in T+4 (the interval count reached by the aligned record of the store or of one
of the three instructions before it, for example) and the bank free, the store lands in the VP
cycle and its entry is validated in T+6, so in T+5 it is written but not validated. If the bank
grants another source in T+4, the entry is not yet written in T+5. A load that core 0 issues right
behind the store and that reads an open entry is handed to forwarding in T+3 and reports a busy
decode from T+4 until its decode, which holds that VP off until the store has landed.

The entries of the closing epoch hold validated data from the VP on, so every error found in
them is classed as validated, also before their validated bits are set. No per-entry state is
needed for this. From the VP until the close no store of the next epoch reaches the ring,
because the VP needs the context's port queues and the match stage free of stores, and the intake
then holds the ring's stores while the validate is pending. Every written entry of the ring
without its validated bit therefore belongs to the closing epoch. The pending validate of the ring
is its closing bit. The journal maps it onto the banks that the ring owns (both banks in lockstep,
bank r for split ring r) and hands the tag array and forwarding one closing bit per bank:

* The tag array classes a check error of such an entry as validated. It raises no report in
  open data, holds the ring's requests and makes the entry a repair candidate (see `Tag repair`_).
  The VP pulse is not needed in the bit, because an open tag that fails its check in the VP
  cycle holds that VP off.
* Forwarding classes a read as validated when it is granted while the ring's validate is pending.
  The VP pulse is not needed there either, because a read of an open entry keeps the VP from
  being taken from its request to its decode.
* The insert decode never sees such an entry. The VP needs no store of the context reading, and
  stores of the next epoch wait at the intake until the close.
* The drain reads only entries below ``start``, which have their validated bits set.

``a_no_open_tag_report_in_close`` in ``srr_journal_checker.sv`` and ``a_closing_read_validated``
in ``srr_forward_checker.sv`` check that no error of a closing ring is reported as open data.

The VP does not wait for an empty in-flight table. A store spends its port-queue cycle and three
cycles in the table, so with one store every four cycles the table is seldom empty, and a VP that
waited for it would run into the write hold at every watermark trigger.

A trigger that has waited 8 cycles in the running state raises the write hold toward the ports
until the VP. A trap or SYSTEM commit that cannot take its VP in the cycle of the commit halts the
cores. After they have been halted for 4 cycles the context takes the VP, streams the new
checkpoint and restarts them.

Rollback
~~~~~~~~

A unit registers its error report before the sequencer sees it (the drain registers it twice).
D below is the cycle in which the unit detects the error. The commit interface takes a parity
input, and compares the two cores' records, one cycle before the records reach the aligned
stream, so that the report arrives together with them and no VP can include them. A store commit
that fails its pending-store check keeps the queue from reading empty in its cycle, which blocks
the VP of that cycle. For a parity input D is the cycle of the pin, or two cycles after it for
core 0 in lockstep.

.. list-table:: Recovery sequence (core halting one cycle after abort)
   :header-rows: 1
   :widths: 14 14 72

   * - Split
     - Lockstep
     - Action
   * - D+1
     - D+1
     - The report reaches the sequencer, which chooses rollback or escalation (retry count, trap
       window). No VP is taken in this cycle.
   * - D+2
     - D+2
     - Abort to the cores of the context, journal discard, and squash of the ports, forwarding
       and the commit records, stagger line included.
   * - D+3
     - D+3
     - The cores report halted.
   * - D+4
     - D+6
     - Restore pulse and checkpoint discard
   * - D+7 to D+22
     - D+9 to D+24
     - Restore beats
   * - D+23
     - D+25
     - Restart of core c in split mode, of core 0 in lockstep. The port of each core leaves
       squash when its core restarts.
   * -
     - D+27
     - Restart of core 1 in lockstep

A tag error of an open entry is reported in every cycle until the discard clears the entry. The
journal applies the discard in the first abort cycle, D+2, so the last report arrives in D+3,
while the context still aborts. A discard is held only while the ring's validate is pending, and
the tag array reports no open error in such a ring, because every unvalidated entry then belongs
to the closing epoch. The upset holds the VP off in D (busy decode) and D+1 (error report), so no
close can start before the discard. ``a_open_tag_report_ends`` and
``a_no_open_tag_report_behind_discard`` in ``srr_journal_checker.sv`` check both halves.

In lockstep the abort lasts until the cores have been halted for three cycles. Core 0's last
records and the parity inputs that go with them are still in the stagger line when the cores
halt, and a parity report on one of them is flagged up to two cycles after the halt. The wait
keeps that report inside the abort, where it changes nothing, so one upset that core 0 reports
on several records starts one rollback and is counted once toward the retry limit.

The trap window counts the trap and SYSTEM retirements that the commit interface reports ahead
of squash and stagger. A SYSTEM instruction that retires while the abort takes effect, or that
is still in the stagger line, therefore turns the rollback into an escalation.

An error report that would roll back and reaches the sequencer before the restart of the context's
first core starts the stream again with no new abort. A restart that the checkpoint has already
registered is then withheld by the new restore pulse, so a report in the cycle of the last beat is
covered as well. A later report, in lockstep one in core 0's restart cycle or in the cycle after it,
starts a new abort, and the abort withholds core 1's pending restart. Because the context is still
restoring, that abort restarts the restore and is not counted as a new rollback. No core therefore
restarts with abort or halt high. A report that would roll back and reaches the sequencer while the
context aborts changes nothing, since the abort already discards the epoch. The parity inputs are
not masked by the commit squash, so a parity pin held high restarts the restore and counts toward
the retry limit once the abort has ended. The drain keeps running through the whole sequence, apart
from the one-cycle hold described below.

An uncorrectable error in validated data, a journal state error, a rollback with the retry count
at RETRY_LIMIT, or an error in the trap window escalates instead. At D+2 both contexts stop, the
cores are aborted and halted and ``reset_request_o`` rises. D+1 is therefore the escalation flag
of the interface specification. The drain is stopped at D+1 from the OR of the registered reports,
before the escalation is decided, so the stop adds no logic to the decision path. In that cycle
the drain issues no AW and sends no W beat of the AW held in its register, and the memory port
takes no AW from the drain. If the report turns out to be a rollback, the drain resumes in the
next cycle, having lost that one cycle. The drain also stops by itself in the cycle in which it
decodes a double error.

The memory port's AW register slice can hold a second AW behind the one it presents. When memory
takes the presented AW in a stop cycle or later, the port keeps AWVALID low in the next cycle and
holds the second AW back for as long as the stop lasts, so the second AW never follows the first
with AWVALID staying high. The port sends a W beat only from the cycle after the AW of its write
has been presented, which it tracks with a count of the beats of presented AWs. The beats of a
held AW therefore never reach memory, and the presented AW and every write that memory has taken
complete with all their beats and their B. In the drain the held writes stay counted as
outstanding until reset, which nothing waits for after an escalation. Waiting for the AW costs no
throughput, because the drain's beats trail their AW by one cycle in any case.

A trap or SYSTEM record that the commit interface reports while the context aborts turns the
rollback into an escalation with no report of its own in that cycle. The context's escalation
request joins the OR of the stop, so the drain and the port's AW intake stop in the cycle of that
decision as well. Writes drained between the rollback's flag and that cycle carry validated data
that the error did not touch, and the interface specification places the flag of this escalation
at the decision.

The sequencer keeps one report slot for the error log. The report that starts a rollback goes
into the slot instead of the log, because a trap or SYSTEM record of the abort can still change
its cause to 12. While the slot is full, every new report of either context is dropped, since it
was flagged later. The slot is emptied into the log when the owning context's abort ends, also
when that end is an escalation, and with cause 12 when the context's own late SYSTEM record
caused it. A rollback of the other context that starts while the slot is full leaves no report,
so at most one report waits at a time. The slot adds a 2:1 mux ahead of the registered log
output and no logic to the rollback decision. ``log_in_flag_order`` in
``srr_sequencer_checker.sv`` checks that the first report logged after a rollback starts is
that rollback's own report.

Device accesses
~~~~~~~~~~~~~~~

A core port sets its device-store flag when it accepts a device store, and holds every later
store at AWREADY while the flag is set. The flag is the device-store trigger of the context. It
is cleared by the VP of the context (the VP closes the epoch that holds the store) and by a
squash, which discards it. A device store accepted in the VP cycle belongs to the next epoch, so
its set wins over the clear.

A device load at the head of a port queue first meets the replay entry (``srr_device_replay``)
of the port. The entry holds one word address, the fill (data and response) and three marks:
filled, consumed and committed.

.. list-table:: Device load at the head of the port queue
   :header-rows: 1
   :widths: 40 60

   * - Entry
     - Action
   * - Free
     - Device trigger. After the VP, with the context's journal empty (``journal_seq_empty_o``),
       the drain idle and, in lockstep, core 1's request confirmed, the load goes to the journal
       and on to memory.
       Forwarding allocates the entry when it issues the read.
   * - Held, not consumed, same word address
     - No trigger. The load waits for the fill and for every earlier load of the port to be
       answered, then takes its answer from the entry and leaves the queue. The entry is marked
       consumed.
   * - Held, not consumed, other word address
     - Error report DEVICE_REPLAY, once until the next squash. The load is not sent.
   * - Held and consumed
     - The load waits until the entry is released. It raises the device trigger once the entry
       has seen the earlier load's commit, because a VP taken ahead of that commit would not
       release the entry and the stalled core would get no further device VP.

The first answer of the read also consumes the entry when the response reaches a live load.
Every squash of the port clears consumed and committed, because the rollback returns to a VP ahead
of the load. The entry watches the aligned stream of its context for the load's commit. The core
retires the load no earlier than the cycle of its R handshake, while records of older
instructions can still be in the stagger line, so the watch starts 1 cycle after the answer in
split mode and 3 cycles after it in lockstep, and takes the first load record after that. A VP
that includes this record, the record of the VP cycle included, releases the entry.

Drain handshake
~~~~~~~~~~~~~~~

COMMAND.DRAIN halts the cores of each context of the mode. Once they have been halted for 4
cycles the context takes its VP, waits until its journal is empty and the drain has no write of
the ring outstanding, and reports DRAINED.

While it waits, the context holds ``abort`` and the port squash of its cores, as in the abort of
a rollback, so each core takes the responses it is still owed and core 1 in lockstep is answered
from its owed lists. The context leaves the wait only once every core port reports
``port_seq_answered_o`` (no B or R queued, presented or burst beat pending) and, for core 1, the
lockstep unit reports ``lockstep_seq_answered_o`` (owed lists empty, no held beat). The mode
therefore changes with nothing owed to either core. This matters because a mode change flushes
core 1's owed lists and the queues of a port that it disables, and because a beat held from split
mode cannot be mirrored to core 1 in lockstep.

The journal reports a ring empty (``journal_seq_empty_o``) when its claim count is zero, its
in-flight table holds no store of the ring, no validate of the ring is pending and its match
stage holds no request of the ring. The claim count takes a store from its reservation at the
port to the free of its entry, so a store of the closing epoch that lands after the VP keeps the
ring from reading empty, although ``tail - head`` is still zero while it lands. The device-load
release and DRAINED both use this signal. COMMAND.RESUME restores each core of the mode then in
CTRL.MODE from its checkpoint and restarts it, so a restore into lockstep streams file 0 to both
cores and copies it into file 1.

Checker self-test
-----------------

``srr_apb_selftest`` in the register block encodes the journal and checkpoint patterns, flips
the chosen positions and registers the two code words, so the broadcast to the decoders leaves
flops. The patterns, the comparator and request records with their flips, and the enable of each
word leave flops too. Every bit of the broadcast has a flop of its own that drives only its output,
loaded in the same cycle as the pattern or flip register it copies, so that a write reaches the
broadcast in the cycle after it, as the register itself does. Every decoder instance keeps its
place in the live path and gets a multiplexer in front of it, selected by a registered copy of
CTRL.SELFTEST.

.. list-table:: Self-test multiplexers
   :header-rows: 1
   :widths: 35 65

   * - Decoders
     - Where the self-test word enters
   * - Forwarding and drain, both banks
     - Before the code-word register of ``srr_journal_bank``, which feeds the forwarding and the
       drain decoder of its bank. The multiplexer sits between the SRAM output and the register,
       so the decoder path is unchanged.
   * - Checkpoint files 0 and 1, words a and b
     - Before the code-word register of ``srr_checkpoint_stream``, which the restore streamer and
       the scrubber share.
   * - Journal merge
     - On the registered word, in front of the decoder in ``srr_journal``. The tag fields of the
       merged word come from the stage register and not from the macro, so there is no single
       register to put it in front of. It adds one multiplexer level between flops and the
       decoder.
   * - Commit comparator
     - In front of ``srr_commit_compare``. The comparator records are the pattern repeated over
       the record, and the one-hot flip comes from the flip register.
   * - AXI request compare
     - In front of ``srr_request_compare`` in ``srr_lockstep_axi``, on both requests and on the
       B and R valids that qualify the ready bits. The words are built as for the commit
       comparator, from the request pattern and flip registers.

Each site computes its verdict (class, syndrome and whether the info bits at the decoder output,
corrected when the class is 1, equal the pattern), and ``srr_apb_selftest`` captures every
verdict in each cycle while CTRL.SELFTEST is 1. A result is readable 4 cycles after the write
that set its pattern: pattern register, code-word register, decoder register, result register.
Each site masks its error report while self-test is on, so no verdict reaches the sequencer.

Tag checkers
~~~~~~~~~~~~

The tag checker of every entry reads its own flops only, and a multiplexer in front of each of
the 128 checkers would cost more than the checkers. ``srr_tag_selftest`` in ``srr_journal``
therefore tests them through the paths they serve. It writes tags into one entry after the other
through the landing path of the tag array, and takes the verdict from the journal's registered
error report, which the per-bank OR trees and the word-address reduction of a real tag error
feed. Its hooks are small and sit outside the entries:

* a multiplexer on the landing fields and slot of ``srr_journal_tags``, ahead of the shared
  encoder,
* 7 XOR gates after that encoder, which flip check bits of a self-test tag and are 0 otherwise,
* the tag array's clear input, which the sequencer pulses to clear the entry it has tested,
* the state cross-check, which ignores the written flag of a self-test entry while a run is busy,
* the journal's error output to the sequencer, which is held at 0 while CTRL.SELFTEST is 1 or a
  run is busy.

The sequencer is a pipeline with no wait state. In each cycle the issue stage picks the next
step of the current entry and registers the write or the clear (write stage). The tag lands at
the end of that cycle, the entry's checker and the reduction see it in the next cycle (check
stage), the error stage registers the report, and the report stage compares it with the step's
expectation. The judge stage adds the outcome to the entry and, at the entry's clear step, to the
count, the first failing entry and the fail flag. A run issues 49 steps per entry, so it takes
49 × JournalDepth cycles of issue and 4 cycles to drain the pipeline. It has 143 flops, 35
of them for the written fields.

.. list-table:: Steps of each entry
   :header-rows: 1
   :widths: 12 34 34 20

   * - Step
     - Fields before the flips (info bits 34:0)
     - Flipped tag bits
     - Expected report
   * - 0
     - zeros
     - none
     - none
   * - 1 to 35
     - a one at info bit step - 1
     - none
     - none
   * - 36
     - ones
     - none
     - none
   * - 37 to 43
     - ones for even k, zeros for odd k, k = step - 37
     - check bit k
     - tag error
   * - 44
     - ones
     - info bit 34
     - tag error
   * - 45
     - zeros
     - info bits 0 and 17
     - tag error
   * - 46
     - 0x5_5555_5555
     - check bits 0 and 6
     - tag error
   * - 47
     - 0x2_AAAA_AAAA
     - info bit 5 and check bit 3
     - tag error
   * - 48
     - the entry is cleared
     - none
     - none

A tag error must carry the word address that the entry holds, the flipped bits included, and
cause 7 in open data, and no ring may report a validated tag error. The clean steps make every
node of each syndrome tree take both values while every syndrome bit is 0, so a stuck node of any
tree turns the check output to 1. The single check-bit flips set one syndrome bit alone, which
exposes a stuck-at-0 in the OR of the syndrome bits. The clear after a flipped tag exposes a check
output that ignores the written flag, and the error steps with an all-zero and an all-one word
address drive every input of the address reduction both ways. The steps are listed in
``dv/tests/cases/tag_selftest_steps.txt``, which ``scripts/selftest_patterns.py`` writes, and
``make unit-tagselftest`` checks that every entry receives exactly those tags in that order.

The validated half of the reduction sees only 0 on its validated inputs during a run, because a
self-test tag is written open, so its stuck-at-0 faults are not detected. Writing validated tags
would start tag repairs, which read the SRAM.

Fault simulation
~~~~~~~~~~~~~~~~

``make selftest-coverage`` synthesizes one journal decoder, one checkpoint decoder and the two
comparators with the result compare (``dv/fault/srr_fault_checkers.sv``) to simple gates with
Yosys and fault-simulates the pattern list with kyupy. Every instance of a code gets the same word
and is the same netlist, so each fault of the single instance counts once per instance (6
journal, 4 checkpoint, 1 commit comparator, 1 request compare). The multiplexers, the encoders
and the result registers are not in the fault list.

Two more netlists hold one tag checker (``dv/fault/srr_fault_tag_checks.sv``) and the tag error
reduction over 128 entries with its lockstep and split outputs. They are synthesized apart, because
in one netlist a change to the reduction let abc map the unchanged checker differently. Every
entry receives the same 49
steps, so the faults of the one checker are simulated under those steps and count 128 times. A
fault counts as detected when the checker's output differs from the expected report in one
step. The reduction is simulated through a whole run in lockstep, 6,272 vectors in which entry e
reports what its checker should, the entries before it hold the fields of step 47 and those after
it a zero word address. A fault of the reduction counts as detected when the report stage would
find a wrong verdict in one vector. The reduction netlist is synthesized from
``srr_journal_tag_reduce``, the module that ``srr_journal_tags`` instantiates, so the two cannot
differ.

Budgets
-------

.. list-table:: Budgets of the architecture plan and the RTL
   :header-rows: 1
   :widths: 18 16 66

   * - Budget
     - Plan
     - RTL
   * - Clock
     - 10.4 ns
     - Two-stage match (compare, then one-hot select), SRAM output registered before the
       decoders, forwarding merge in a separate stage. The setup slack that ``make synth``
       reports is given in the README (Measured results).
   * - Recovery
     - 48 cycles
     - D+27 in lockstep and D+23 in split mode by the sequence above, 29 cycles from core 0's
       parity pin in lockstep. The measured recovery times are given in the README (Measured
       results).
   * - Commit-rate loss
     - Under 2% at interval 256
     - Met in both modes by the epoch close of `Validation points`_, which lets the VP of a
       trigger be taken while stores of the closing epoch are still landing. ``make perf``
       measures the loss (README, Measured results).
   * - SRAM ports
     - 1 access per bank per cycle
     - As planned, with a rotating four-way arbiter per bank
   * - RAM
     - 2 macros of 64x64
     - 2 banks of 64 rows by 40 bits
   * - Flops
     - About 16,500
     - Above the budget. The count after ``make synth`` is given in the README (Measured results).
   * - Cells
     - About 55,000
     - Far above the budget. The count after ``make synth``, with the clock gates and the two
       macros, is given in the README (Measured results), and its section Synthesis by unit
       breaks it down by unit. The layout runs unit by unit at a journal depth of 32, because the
       design at that depth is still past 90,000 cells.

Where the rules sit
-------------------

.. list-table:: Rules of the plan in the RTL
   :header-rows: 1
   :widths: 55 45

   * - Rule
     - Files
   * - Readys low in reset, one request per cycle, write before read, B at acceptance, bursts
       and wide transfers answered SLVERR
     - ``srr_core_port.sv``, ``srr_mem_port_skid.sv``
   * - A store is accepted only with a free, reserved ring entry
     - ``srr_core_port.sv``, ``srr_journal_ring.sv``
   * - Lockstep mirror, request compare, device read confirmation
     - ``srr_lockstep_axi.sv``
   * - Commit alignment and compare, pending-store check, trap and SYSTEM reports
     - ``srr_commit_if.sv``, ``srr_commit_pending_queue.sv``
   * - Two-stage match, coalescing, one open entry per word
     - ``srr_journal.sv``, ``srr_journal_tags.sv``, assertion ``a_one_open_per_word`` in
       ``srr_journal_checker.sv``
   * - In-flight store table, newest store per lane by age
     - ``srr_journal_inflight.sv``
   * - Tag check and the w/v cross-check against the pointers
     - ``srr_journal_tags.sv``, ``srr_journal_ring.sv``
   * - Tag repair, with lookups, intake and frees held while it runs, and the report of a tag
       that a landing store rewrote before its repair
     - ``srr_journal_repair.sv``, ``srr_journal.sv``, ``srr_drain.sv``, assertions
       ``a_repair_keeps_allocation``, ``a_repair_writes_own_allocation`` and
       ``a_rewrite_reported`` in ``srr_journal_checker.sv``
   * - Bank arbitration
     - ``srr_journal_bank.sv``
   * - Lane priority, wait on older validated entries, memory read after the lookup, slot hold
     - ``srr_forward_select.sv``, ``srr_forward.sv``, ``srr_forward_memory.sv``
   * - At most one newest validated match per lookup, else a journal state error
     - ``srr_forward_select.sv``, ``srr_forward.sv``, assertion ``a_newest_conflict_reported`` in
       ``srr_forward_checker.sv``
   * - In-order drain, bursts, 8 outstanding, device writes alone, SLVERR, containment
     - ``srr_drain.sv``, ``srr_drain_lane.sv``, ``srr_mem_port.sv``
   * - Two-slot checkpoint, VP flip, scrubber, restore stream, file copy
     - ``srr_checkpoint_file.sv``, ``srr_checkpoint_stream.sv``, ``srr_checkpoint.sv``
   * - VP triggers and conditions, deferral hold, trap window, retry limit, rollback,
       escalation, device-load release, drain handshake
     - ``srr_sequencer_context.sv``, ``srr_sequencer.sv``, ``srr_sequencer_error_merge.sv``
   * - Store hold behind an open device store, device replay entry
     - ``srr_core_port.sv``, ``srr_device_replay.sv``, ``srr_forward_memory.sv``, assertions in
       ``srr_device_replay_checker.sv``
   * - Registers, error log, counters, interrupt
     - ``srr_apb_regs.sv``, ``srr_apb_counters.sv``, ``srr_apb_counter.sv``

Protocol models
---------------

Two Murphi models check the protocol ahead of the RTL. ``make model`` compiles them with rumur and
runs each for at most 300 seconds.

``model/srr_protocol.m`` exchanges the messages of one journal ring: stores and device stores of
the open epoch, validate, rollback, drain issue, the memory write and the B response, and a
one-register checkpoint. Its constants are 2 addresses, 2 values, a ring of 3 entries, 2 writes
outstanding and 2 epochs per run. Each message asserts that its state expects it. The model checks
that writes reach memory in ring order, that a device write sees memory as program order had it
when the device store was accepted, that a rollback restores the register value of the VP, and
that memory equals the validated image once the journal is empty, together with one open entry
per address and no open entry issued. It leaves out loads, ECC, bursts, SLVERR, split mode, device
loads and the replay entry, escalation, the VP conditions and all timing. It passes through
684,480 states. It fails within 5,153 states when the hold of stores behind an open device entry
is removed, and within 90 states when the VP-cycle register write is applied after the flip.

``model/srr_pipeline.m`` runs the insert and lookup pipeline cycle by cycle: match, select, SRAM
read, then write or load answer, with the tags, the in-flight table, VP flash, discard, the drain
of the head entry and slot reuse. Its constants are 2 slots, 1 word address, 2 byte lanes and 2
in-flight entries, and its stores write the whole word or lane 0 alone. In each cycle it takes any
request, a VP request or an error, and a drain step. A load chooses the source of each lane at
select and reads those sources in the next stage. The model asserts that each load returns the
newest byte of each lane it needs, and it checks one open entry per address and that memory
equals the validated image once everything is empty. It leaves out the banks and their
arbitration, ECC, the second context, device accesses, the port queue and reservations, memory
latency, bursts and the wait of the drain for its B, and it holds one load per stage.

To stay within the five minutes that ``make model`` allows, the model is cut down further. Every
store writes the complement of the newest value of each byte it writes, so a load that returns a
stale byte always differs from the expected value, and stores that rewrite the value a byte
already holds are left out. A byte that returns to an older value after two stores is therefore
not told apart from the newest one. The data of a drained or discarded slot, the bytes that a
store does not write and the address of an empty slot are undefined, and the ring pointers and
the age pointer of the in-flight table are set to 0 whenever the journal, the table and the
pipeline are empty. Cut down this way, it passes
through 589,868 states in 244 seconds (``make model``, 8 threads on a shared 8-core machine with
a load average near 38). The protocol model took 41 seconds in the same run.

The modelling had to decide these rules, which the RTL follows:

* The in-flight table is searched in age order so that the newest store of a lane wins
  (``older_q`` in ``srr_journal_inflight.sv``).
* A store enters the in-flight table only when the table has a free entry. Otherwise it waits
  (the journal does not take it from the port).
* A store behind an in-flight store of the same word whose merge is still pending waits until
  that merge is final.
* A load chooses the source of each lane once and reads that source even if a VP comes in
  between. A VP turns the ``newer_open`` of an older validated entry into ``newer_validated``, so
  a load that chose again after it would skip that entry and read memory before the entry has
  drained. Forwarding records the chosen slots at the lookup for this reason.

Differences from the specification
----------------------------------

These points of the RTL differ from the interface specification or from the plan. The design
review names the tests and runs that show them.

* The replay entry recognizes the device load's commit as the first load record of its context
  on the aligned stream after the answer. This relies on an in-order core that retires every
  older instruction before it presents the load's AR, as the behavioral core model does.
