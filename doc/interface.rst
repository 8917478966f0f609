Sioule-RRU interface specification
==================================

Sioule-RRU is a rollback-recovery block placed between the data ports of two RV32IM cores and
memory. Every store that a core issues waits in a store journal until the epoch that wrote it has
been validated, and only then is it written to memory. The register writes that the cores report
on their commit ports are kept in a register checkpoint. When the block detects an error, it
discards the open epoch, restores registers and PC from the checkpoint and lets the cores execute
again from the last validation point (VP). An uncorrectable error in validated data stops all
writes and requests a reset instead.

This document specifies what you see at the ports, and the register description specifies the
registers. The two are written so that you can verify the block from them alone. Where the RTL
behaves differently, the RTL is wrong.

Clock and reset
---------------

The block has one clock, ``clk_i`` (96 MHz, 10.4 ns, on IHP SG13G2), and one active-low reset,
``rst_ni``. There is no clock-domain crossing. ``rst_ni`` is asserted asynchronously and its
deassertion is synchronized by two flops inside the block. The block therefore leaves reset on
the second rising edge of ``clk_i`` at which ``rst_ni`` is high. The first cycle after reset is
the cycle that follows that edge.

While the block is in reset, and until the first cycle after reset, every ready it drives is low:
AWREADY, WREADY and ARREADY of both core ports, BREADY and RREADY of the memory port, and PREADY
of the APB port. Every valid it drives is low as well, and so are ``irq_o`` and
``reset_request_o``. No port accepts a transfer while the logic behind it is in reset.

Because the block has a single clock domain and a single reset, no part of it can be reset
alone. The cores, the memory and the APB master must be reset together with the block, because
an AXI or APB transfer in progress at reset would otherwise be lost on one side. That combined
reset is what ``reset_request_o`` asks for.

After reset the following holds:

* Both contexts are HALTED, both cores are held halted (``halt`` high on both restore ports), and
  the journal and the checkpoint files are empty.
* The registers hold their reset values (see Register map in the register description). The
  mode is lockstep.
* The configuration window is open until the first START command (see Configuration window in
  the register description).
* In the first cycle after reset the APB port accepts a transfer and completes it with no wait
  state. Reads return reset values.
* A request presented on a core port in the first cycle after reset is accepted and answered
  with no side effect, as described in `Requests while a context does not run`_.

Ports
-----

Every port uses the types of the package ``srr_pkg``. The top level is ``srr_top``, with one
parameter, ``JournalDepth`` (default 128). A value below 128 is used only for the reduced layout
and changes no rule in this document apart from the journal capacity.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 26 8 24 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - Clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low
   * - ``core_axi_req_i[c]``
     - in
     - ``srr_axi_req_t``
     - AXI4 requests of core c's data port (the block is the slave)
   * - ``core_axi_rsp_o[c]``
     - out
     - ``srr_axi_rsp_t``
     - AXI4 responses to core c
   * - ``core_commit_i[c]``
     - in
     - ``srr_commit_t``
     - Commit record of core c, one per retired instruction
   * - ``core_parity_error_i[c]``
     - in
     - ``logic``
     - Parity error detected inside core c, one error per high cycle
   * - ``core_halted_i[c]``
     - in
     - ``logic``
     - Core c is halted
   * - ``core_restore_o[c]``
     - out
     - ``srr_restore_t``
     - Abort, halt, restore beats and restart toward core c
   * - ``mem_axi_req_o``
     - out
     - ``srr_axi_req_t``
     - AXI4 requests toward memory (the block is the master)
   * - ``mem_axi_rsp_i``
     - in
     - ``srr_axi_rsp_t``
     - AXI4 responses from memory
   * - ``apb_req_i``
     - in
     - ``srr_apb_req_t``
     - APB4 requests (the block is the slave)
   * - ``apb_rsp_o``
     - out
     - ``srr_apb_rsp_t``
     - APB4 responses
   * - ``irq_o``
     - out
     - ``logic``
     - Interrupt, level, high while an enabled interrupt status bit is set
   * - ``reset_request_o``
     - out
     - ``logic``
     - Reset request after escalation, held high until reset

The AXI structs carry the AXI4 signals that the block uses. Signals not listed (QoS, region,
user) do not exist on these ports.

.. list-table:: AXI4 request fields (``srr_axi_req_t``)
   :header-rows: 1
   :widths: 30 70

   * - Field
     - AXI4 signal
   * - ``aw_valid``, ``aw.id``, ``aw.addr``, ``aw.len``, ``aw.size``, ``aw.burst``,
       ``aw.lock``, ``aw.cache``, ``aw.prot``
     - AWVALID, AWID (4 bits), AWADDR (32 bits), AWLEN, AWSIZE, AWBURST, AWLOCK, AWCACHE, AWPROT
   * - ``w_valid``, ``w.data``, ``w.strb``, ``w.last``
     - WVALID, WDATA (32 bits), WSTRB, WLAST
   * - ``b_ready``
     - BREADY
   * - ``ar_valid``, ``ar.*``
     - ARVALID and the AR fields, as for AW
   * - ``r_ready``
     - RREADY

.. list-table:: AXI4 response fields (``srr_axi_rsp_t``)
   :header-rows: 1
   :widths: 30 70

   * - Field
     - AXI4 signal
   * - ``aw_ready``, ``w_ready``, ``ar_ready``
     - AWREADY, WREADY, ARREADY
   * - ``b_valid``, ``b.id``, ``b.resp``
     - BVALID, BID, BRESP
   * - ``r_valid``, ``r.id``, ``r.data``, ``r.resp``, ``r.last``
     - RVALID, RID, RDATA, RRESP, RLAST

The APB struct carries PSEL, PENABLE, PWRITE, PADDR (12 bits), PWDATA, PSTRB and PPROT, and the
response carries PREADY, PRDATA and PSLVERR.

Core data ports
---------------

Each core's data port is an AXI4 slave of 32 bits. A core port serves single transfers of up to
32 bits. The block answers each of them with a response whose ID is the request's ID.

.. list-table:: Use of the request fields on a core port
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Rule
   * - AxLEN
     - Must be 0. A burst (AxLEN above 0) is answered SLVERR with no side effect.
   * - AxSIZE
     - 0, 1 or 2. A larger size is answered SLVERR with no side effect.
   * - AxADDR
     - Byte address. A load needs the byte lanes from ARADDR[1:0] up to the end of the
       ARSIZE-aligned container. A store writes exactly the lanes set in WSTRB.
   * - WSTRB
     - Any value. A store with no strobe set takes part in the journal like any other store and
       leaves memory unchanged.
   * - AxBURST, AxLOCK, AxCACHE, AxPROT
     - Ignored. Exclusive accesses are not supported and are never answered EXOKAY.
   * - WLAST
     - Ignored on a single transfer. On a burst the port counts AWLEN + 1 beats.

Normal operation
~~~~~~~~~~~~~~~~

A store is accepted in the cycle in which the later of its AW and W handshakes completes. The
port may take AW and W in the same cycle or in either order. It sends the B response once the
store is accepted (write-behind), with BRESP OKAY. The data reaches memory only after the epoch
that holds the store has been validated.

A load is accepted in the cycle of its AR handshake. The port answers it with one R beat, RLAST
high, RDATA the whole 32-bit word (lanes that the load does not need carry no meaning), and RRESP
OKAY, or the RRESP of the memory read if the load needed one.

The following rules hold for every core port:

* The port accepts at most one new request per cycle.
* The requests of one core are served in acceptance order. A load presented in the cycle in
  which a store of its core is accepted is accepted in a later cycle, and it sees the store.
* B responses come in the order of acceptance of the stores, R responses in the order of the
  loads.
* A store is accepted only while its context's journal ring has an entry free for it, even if
  the store would coalesce into an open entry. A full ring holds the core at AWREADY until the
  drain frees an entry.
* If you hold BREADY or RREADY low, the port stops accepting new requests once its response
  buffer is full. No response is lost.
* A B or R beat that the port presents stays unchanged until the core takes it, across a squash,
  an abort, a restart and a mode change.
* A burst on a write is answered after its last W beat with one B of SLVERR. A burst on a read is
  answered with AxLEN + 1 R beats of SLVERR, RLAST on the last. Neither changes the journal,
  memory or any register, and neither takes journal space.

Lockstep mode
~~~~~~~~~~~~~

In lockstep only core 0's port is served. Every ready and valid toward core 1
(``core_axi_rsp_o[1]``), and the payload of every valid B and R, equals that toward core 0 two
cycles earlier, so core 1 sees exactly the inputs that core 0 saw and the two deterministic cores
stay two cycles apart. Core 1's requests are not served. They are compared with core 0's
requests of two cycles earlier: every valid, the payload of each channel whose valid is set, and
BREADY and RREADY. A difference is an AXI mismatch error.

The block counts the writes and reads that core 1 has been granted and not yet answered. A
mirrored B or R is passed to core 1 only if its ID is that of core 1's oldest such write or read,
and is withheld otherwise. This happens only when core 1 has left core 0's path (an upset in
core 1 that skips a store, for example), in the cycles between the request compare and the
squash of the recovery, so core 1 never receives a response to a request it did not make.
Once core 1's BREADY or RREADY differs from core 0's, which is an AXI mismatch, a B or R that core
1 has been shown stays until core 1 takes it, even where the mirror no longer shows it.

The mirror does not hold while the context recovers or does not run. During a rollback, in the
cycles given in `Recovery`_, and while the context is halted, waits for its drain, is drained or
is escalated, each port answers its own core, core 1's port after core 1 has taken the responses
it is owed.

Order between the cores
~~~~~~~~~~~~~~~~~~~~~~~

In split mode the two cores work on separate journal rings. A load of one core never takes data
from the other core's journal entries. The order in which the two cores' stores reach memory is
free, and so is the time at which a store of one core becomes visible to the other core's loads.
If the two cores share data in split mode, you must pass it through a drain handshake.

Commit port
-----------

Each core reports every retired instruction on its commit port in the cycle it retires. The
port has no backpressure.

.. list-table:: Commit record (``srr_commit_t``)
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - An instruction retires in this cycle
   * - ``pc``
     - 32
     - PC of the instruction
   * - ``next_pc``
     - 32
     - PC of the instruction that follows in execution, after branches, jumps and traps
   * - ``insn``
     - 32
     - Instruction word
   * - ``rd``
     - 5
     - Destination register, 0 means no register write
   * - ``rd_value``
     - 32
     - Value written to ``rd``
   * - ``store_valid``
     - 1
     - The instruction is a store
   * - ``store_addr``
     - 32
     - Store address as presented on AWADDR
   * - ``store_data``
     - 32
     - Store data as presented on WDATA
   * - ``store_strb``
     - 4
     - Store strobes as presented on WSTRB
   * - ``trap``
     - 1
     - The instruction took a trap. ``next_pc`` is then the trap handler address.

A SYSTEM instruction is one with ``insn[6:0]`` equal to ``7'b1110011`` (ECALL, EBREAK, MRET,
WFI and the CSR instructions).

The block expects the following of every core:

* A store commits in the cycle of its AW/W acceptance or later, and the core presents no further
  store before the previous one has committed. Commits of stores come in acceptance order.
* ``store_addr``, ``store_data`` and ``store_strb`` of a store commit equal what was accepted on
  AXI for that store.
* The commit port shows no valid record while the core is halted.

Each commit record goes onto the aligned commit stream of its context. In split mode a record
presented in cycle t is on the aligned stream in cycle t+1. In lockstep, core 1's record
presented in cycle t is on the aligned stream in cycle t+1, and core 0's record presented in
cycle t is in cycle t+3, so the two line up. The aligned stream counts retired instructions for
the interval trigger and feeds the checkpoint.

In lockstep the two records that line up form a compared pair. They differ when one is valid and
the other is not, or when both are valid and any field differs. A difference is a commit mismatch
(cause 1), flagged in the cycle in which the pair is on the aligned stream, so no VP takes the
pair in.

Each accepted store is kept in a pending-store queue of its core until its aligned commit record
arrives. The record must match the queue's oldest entry in address, data and strobes. A mismatch,
or a store commit that finds the queue empty, is a pending-store error (cause STORE_CHECK). The
error blocks the VP of that cycle like any other error. In lockstep the pushes come from core 1's
store handshakes (its AW/W valids with the mirrored readys) and the pops from the aligned
records.

Memory port
-----------

The memory port is an AXI4 master of 32 bits. Every output toward memory is driven from
registers, and none depends combinationally on an input from memory.

.. list-table:: Memory-port requests
   :header-rows: 1
   :widths: 22 39 39

   * - Field
     - Writes (drain)
     - Reads (loads)
   * - ID
     - 0 for every write
     - 1 for loads of core 0, 2 for loads of core 1
   * - ADDR
     - Word aligned
     - Word aligned, the load's word
   * - LEN
     - 0 to 3. A device write has LEN 0.
     - 0
   * - SIZE
     - 2
     - 2
   * - BURST
     - INCR
     - INCR
   * - LOCK, PROT
     - 0
     - 0
   * - CACHE
     - ``4'b0010`` (normal), ``4'b0000`` (device region)
     - ``4'b0010`` (normal), ``4'b0000`` (device region)
   * - Beats
     - Every beat of a burst lies in the same 4 KiB page. WSTRB of a beat is the byte mask of its
       journal entry, WLAST marks the last beat.
     - One

A W beat is presented no earlier than the cycle after its AW is first presented. Memory must answer
writes and reads in order per ID, as AXI4 requires. Every access is non-bufferable, because the
ordering of device writes below relies on each B response coming from the final destination.

Writes
~~~~~~

The drain engine writes validated journal entries in ring order. Up to 4 consecutive validated
normal entries of one ring with sequential word addresses, inside one 4 KiB page, go out as one
INCR burst. Up to 8 write transactions can be outstanding, all on ID 0, so their B responses
return in order. An entry stays in the journal, and keeps answering loads, until the B response
of its transaction arrives.

A device entry is always a single beat. Its AW is issued only when no write is outstanding, and
the next AW waits for its B response. Device writes therefore stay ordered with the memory writes
around them, whatever the interconnect does between slaves.

In split mode the two rings are served round-robin. The order between writes of different rings
is free, and the beats of one burst always come from one ring.

A B response of SLVERR or DECERR is logged with the address of the transaction, counted, and sets
the DRAIN_ERR interrupt status. The entries of that transaction are freed all the same, because a
validated store cannot be rolled back. No write is repeated.

Reads
~~~~~

A normal load reads memory only when some lane it needs cannot be supplied from the journal, and
only after its journal lookup. An RRESP of SLVERR or DECERR is passed to the core in RRESP and is
not logged. The memory read of a normal load that a rollback squashes may still be issued, also
after the restart, if the block has not yet presented it. Its response is dropped when it
arrives, as is every response owed to a squashed load. A device load is described in `Device
regions`_.

BREADY and RREADY can be low for any number of cycles. There is no limit on how long memory may
take to answer.

Modes
-----

The block runs in lockstep or split mode (CTRL.MODE). The mode can only change in the
configuration window.

.. list-table:: Modes
   :header-rows: 1
   :widths: 22 39 39

   * - Item
     - Lockstep
     - Split
   * - Contexts
     - One (context 0) for both cores
     - One per core, context c for core c
   * - Journal
     - One ring of 128 entries
     - One ring of 64 entries per core
   * - Errors detected
     - Commit and AXI request mismatch, parity input of either core, pending-store check, ECC
       and journal state
     - The core's own parity input, its pending-store check, ECC and journal state
   * - Core 1 data port
     - Responses mirror core 0's two cycles later, requests are compared
     - Independent port
   * - Core 1 restore port
     - See `Restore port`_
     - Independent
   * - Checkpoint
     - File 0 restores both cores
     - File c restores core c

Epochs and validation points
----------------------------

Each context has one open epoch. A VP closes it: every open journal entry of the context becomes
validated, the checkpoint log of the context is merged into its checkpoint, and the restart PC
becomes the next PC of the last aligned commit. The merge and the restart PC take effect in the
VP cycle. The entries are validated in the same cycle, or a few cycles later when stores of the
closing epoch are still being written into the journal (see `Conditions`_). A VP never stalls a
core.

Triggers
~~~~~~~~

A VP is asked for when one of the following triggers is pending for the context:

.. list-table:: VP triggers
   :header-rows: 1
   :widths: 25 75

   * - Trigger
     - Raised when
   * - Interval
     - The aligned retired instructions since the last VP reach INTERVAL (16 to 1024)
   * - Watermark
     - The ring holds at least WATERMARK entries (WATERMARK/2 per ring in split mode), or is
       full when that is more than the ring holds, and the open epoch is not empty
   * - Device load
     - A device load waits at the context's port and is not answered from a replay entry
   * - Device store
     - A device store of the context has been accepted and its epoch is still open
   * - Trap or SYSTEM
     - An aligned commit has ``trap`` set or is a SYSTEM instruction
   * - Drain
     - COMMAND.DRAIN was written
   * - Force
     - COMMAND.FORCE_VP was written. The trigger stays pending through rollbacks until the VP.

Conditions
~~~~~~~~~~

A VP is taken in a cycle in which a trigger is pending and all of the following hold, counting
the aligned commit of that cycle:

* The pending-store queue of every core of the context is empty, so every store accepted on AXI
  has been seen on the aligned stream.
* No store of the context waits in the core-port queue or in the journal's match stage, so every
  accepted store has made its coalesce or allocate decision.
* No decode of an open entry of the context is in flight.
* The checkpoint scrubber does not find a double error in a dirty log slot of the context in that
  cycle.
* No error of the context is flagged in that cycle.

Stores of the closing epoch that are still being written into the journal SRAM at the VP stay in
the closing epoch. Their entries become validated in the cycle after the last of them is written,
usually 1 or 2 cycles after the VP, and until then the journal takes no store of the context's
next epoch. A rollback in that window discards only the next epoch, as at any other time. The
deferral is not visible at the ports except as a later start of the drain. An ECC or tag error
found in an entry of the closing epoch is an error in validated data, also before the entry has
been marked validated (see `Journal errors at a VP`_).

An error flagged in the same cycle as a VP wins. The epoch is then discarded and nothing is
merged.

The scrubber reads a checkpoint slot in one cycle and decodes it in the next, and the decode
cycle is the error flag of what it finds. Because a VP would make a dirty log slot the checkpoint
slot of its word, no VP is taken in a cycle in which the scrubber finds a double error in a dirty
log slot of the context, so that error always rolls back. A VP taken in the read cycle comes
before the flag, so the slot is then checkpoint data, and a double error found in it escalates.

When a trigger has waited 8 cycles without the conditions holding, the context's ports hold new
writes (AWREADY low) until the VP is taken. This bounds the deferral. Loads are not held.

A trap or SYSTEM commit also halts the core right after that commit (see `Restore port`_), so the
VP follows within a few cycles. The reason is given in `Errors`_.

Commit of the VP cycle
~~~~~~~~~~~~~~~~~~~~~~

The aligned commit of the VP cycle belongs to the closing epoch. Its register write goes into the
checkpoint that the VP creates, and its next PC is the restart PC. Every checkpoint word that is
dirty or written in the VP cycle is merged, and the clear of its dirty bit wins over the set of
the same cycle.

Epoch membership
~~~~~~~~~~~~~~~~

For a VP of a context in cycle t:

* A store accepted on the context's port before cycle t belongs to the closing epoch. A store
  accepted in cycle t or later belongs to the next epoch. In lockstep the port is core 0's.
* A commit record presented in cycle t-1 or earlier belongs to the closing epoch (split mode, and
  core 1 in lockstep). For core 0 in lockstep the bound is cycle t-3.

Store journal
-------------

The journal holds 128 entries. In lockstep they form one ring. In split mode each core's context
gets a ring of 64 entries. Every store accepted on a core port goes into the open epoch of its
context:

* A normal store to a word that already has an open normal entry in the same context coalesces
  into it. The bytes under the store's strobes replace the entry's bytes, and the entry's mask
  becomes the union of both.
* Otherwise the store allocates a new entry at the tail of the ring. Entries drain in allocation
  order.
* A device store is never coalesced. It always allocates its own entry.

A context therefore has at most one open entry per word address (a flipped tag can briefly make
two, see `Tag errors`_), and an epoch drains as its entries in allocation order, each carrying
the newest bytes of its word in that epoch. Stores that coalesce within one epoch reach memory as
one write. Each entry is protected by a (75,67) Hsiao
SEC-DED code over word address, mask, device flag and data. The tag flops of each entry carry
their own 7 check bits of a (42,35) Hsiao code over word address, mask and device flag, so that
every flip of one or two of the 42 tag bits is detected (`Tag errors`_).

When the ring holds WATERMARK entries or more and the open epoch is not empty, the watermark
trigger asks for an early VP. A threshold above the size of the ring acts as the ring size, so
at a JournalDepth below 128 the trigger is raised at the latest when the ring is full. The VP is
taken even while the core waits at AWREADY on a full ring, because a store that has not been
accepted does not block it. A full journal with memory stalled therefore holds the core until the
drain frees entries, and loses nothing.

Loads
-----

A normal load is looked up against every valid entry of its context. Each lane it needs takes its
value from the first source in this list that has it:

1. The newest store of the same core that has not yet been written into the journal (the in-flight
   store table).
2. The open entry of the word.
3. The newest validated entry of the word, if its mask has the lane.
4. Memory.

When a lane would come from memory while an older validated entry has that byte, the load waits
until the older entry has drained, and then reads memory. The result is that every lane of a load
answer holds the newest byte stored to it by the load's own context before the load was accepted,
or, if the context has never stored to that byte or its store has drained, the byte in memory.
Stores accepted after the load are never seen by it.

A load may need two journal reads, one for the open entry and one for the newest validated entry.
When both entries sit in the same SRAM bank the load takes one cycle more. In split mode that is
always the case, in lockstep entry i sits in bank i mod 2.

An ECC error found while a load reads the journal is handled as in `Errors`_. The load answer
carries the corrected data.

The newest validated entry of item 3 is the validated entry of the word whose
``newer_validated`` flag is clear. These flags carry no code, so every lookup checks them: a
normal load whose lookup finds more than one validated entry of its word with the flag clear is a
journal state error, and the escalation squashes the load before it is answered. A lookup that
finds validated entries of its word but none with the flag clear is not an error. Its lanes then
come from memory once every entry validated at the lookup has drained, which still gives the
newest byte, and it can occur without an upset when a load waits in the journal's match stage
(during a tag repair) while a VP closes the epoch.

Load latency
~~~~~~~~~~~~

The load latency is counted from the cycle of the AR handshake to the cycle of the R handshake,
with RREADY high. It is made of the core-port queue, the two-stage journal match, the journal
SRAM read (2 cycles, the macro output is registered), the decode and merge, and the memory read
where one is needed.

.. list-table:: Load latency in cycles (measured by ``make perf``)
   :header-rows: 1
   :widths: 50 25 25

   * - Sources of the needed lanes
     - Lockstep
     - Split
   * - Memory only
     - 8 + L
     - 8 + L to 9 + L
   * - In-flight store table only
     - 6
     - 6 to 7
   * - One journal entry
     - 9
     - 9
   * - Open and validated entry, different banks
     - 9
     - not possible
   * - Open and validated entry, same bank
     - 10
     - 10 to 11
   * - One journal entry and memory
     - 8 + L
     - 8 + L

L is the memory's read latency, from its AR handshake to its R handshake. The figures come from
the ``load_latency`` test, which ``make perf`` runs with L = 5 cycles (a read latency setting of 4
in the memory model), memory writes held 200 cycles so that validated entries stay in the
journal, and no traffic other than the test program's. Where a range is given, the loads of one
class differed by a cycle between the cores or iterations. Each load is classed by the lanes that
its journal lookup finds in the in-flight table and in the supplying entries. In split mode a
core owns one bank, so two entries always share it. A load whose lane must wait for an older
validated entry to drain takes as long as that drain, which depends on the memory's write
latency.

Device regions
--------------

Four regions (REGIONn_BASE and REGIONn_SIZE, in 4 KiB pages) mark non-idempotent addresses. An
address is a device address when its page lies in a region with a size other than 0. Device
accesses must be single transfers. The block guarantees that each device access of the program
happens exactly once at the device, whatever rollbacks occur.

Device stores
~~~~~~~~~~~~~

A device store is accepted into the journal like any store, is never coalesced or forwarded, and
drains once after its epoch has been validated, as a single beat with no other write outstanding.
An accepted device store is a VP trigger. While a context has an open device entry, every later
store of the context, to any address, is held at AWREADY. The hold ends in the cycle after the VP
that closes the epoch, or when a rollback discards the entry. A later normal store to a word
therefore can never be coalesced ahead of the earlier device write, and a second device store to
the same address never needs a second open entry. Loads are not held.

A device store discarded by a rollback never reaches the device. Its re-execution is stored
again.

Device loads
~~~~~~~~~~~~

A device load is held at the core port. It raises the device trigger, so the context takes a VP
(the core stalls on the load, so it quiesces). The block then waits until the context's journal
is empty. Because an entry leaves the journal only with the B response of its write, none of the
context's writes is outstanding then. In lockstep it also waits until core 1's matching request
has compared equal. Only then is the read issued on the memory port.

The journal of a context is empty when all of the following hold:

* no store of the context has been accepted on its port and not yet freed, so no store waits in
  the core-port queue, the journal's insert pipeline or its in-flight store table,
* no entry of the context's ring is claimed, open or validated,
* no validate of the context is pending (a VP whose stores are still landing), and
* no request of the context is in the journal's match stage.

A store of the closing epoch that is still landing after the VP therefore keeps the journal from
reading empty until its entry has drained. The same definition holds for STATUS.DRAINED.

A replay entry of the context, holding the load's word address, is allocated when the read is
issued. The response fills it and is returned to the core. A rollback never drops that response.
A rollback that comes before the read is issued leaves no entry, and the re-executed load goes to
the device as above.

* If a rollback occurs before the load has been validated, the re-executed load matches the
  replay entry, waits for the fill if the device has not answered yet, and is answered from the
  entry with no device access. It raises no trigger, and its answer carries the data and RRESP
  of the fill. It is answered after every earlier load of the port.
* A replay entry that has answered a load is marked consumed, and a rollback clears that mark. A
  consumed entry answers nothing. A new device load of the context waits for the VP that releases
  the entry and then goes to the device as above. It raises the device trigger only once the
  earlier load's commit is on the aligned stream.
* The entry is released at the first VP taken after the load's commit is on the aligned stream.
* A re-executed device load whose word address does not match an unconsumed replay entry is an
  error (cause DEVICE_REPLAY), reported once. The load is neither answered nor sent, and the
  error rolls back like any error in open state.

The load's commit is the first commit record of a load that the context's aligned stream
carries after the answer has left the block. The block relies on the core to retire every
instruction ahead of a load before it presents the load's AR.

Drain handshake and mode change
-------------------------------

You change the mode, the interval and the device regions through the drain handshake:

1. Write COMMAND.DRAIN. Every context of the mode raises halt toward its cores. When its cores are
   halted, the context takes a VP (trigger drain), and the journal drains. From the drain VP on,
   the context also raises ``abort`` toward its cores, and their ports answer as during a
   rollback (see `Recovery`_), so the cores take and discard every B and R they are still owed.
2. STATUS.DRAINED rises and the DRAINED interrupt status is set when, for every context of the
   mode, the journal is empty (see `Device loads`_), memory has returned the B response of every
   drain write, and no core port owes its core a B or R (presented, held or queued, core 1's
   owed responses of lockstep included). ``abort`` then falls, and ``halt`` stays high. A core
   that keeps BREADY or RREADY low with a response owed keeps STATUS.DRAINED low.
3. While STATUS.DRAINED is 1 the configuration window is open. Write CTRL, INTERVAL and the
   regions as needed. Writes to them at any other time get PSLVERR.
4. Write COMMAND.RESUME. The block restores every core of the mode now in CTRL.MODE from its
   checkpoint and restarts it. Entering lockstep restores both cores from file 0 and copies file 0
   into file 1. Entering split restarts each core from its own file.

An error flagged while a context halts for the handshake, before its drain VP, rolls back as
usual, and the handshake goes on after the restart. From its drain VP on, the context waits for
its drain and no longer runs (see `Requests while a context does not run`_). While drained, both
contexts are halted and their ports answer as described there. Because every response is taken
before the configuration window opens, a mode change finds no response owed to either core, and
the cores see the new mode's routing from their restart on.

Restore port
------------

.. list-table:: Restore record (``srr_restore_t``)
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``abort``
     - 1
     - Abandon every instruction in flight and halt
   * - ``halt``
     - 1
     - Halt at the next instruction boundary
   * - ``beat_valid``
     - 1
     - A restore beat is presented
   * - ``beat_index_a``, ``beat_value_a``
     - 5, 32
     - First register of the beat and its value (index 0 is the PC)
   * - ``beat_index_b``, ``beat_value_b``
     - 5, 32
     - Second register of the beat and its value
   * - ``restart``
     - 1
     - Leave the halted state and run from ``restart_pc``, one-cycle pulse
   * - ``restart_pc``
     - 32
     - Restart PC, valid with ``restart``

Requirements on the core
~~~~~~~~~~~~~~~~~~~~~~~~

The core must meet these bounds, which the recovery time depends on:

* When ``abort`` is first high in cycle t, the core abandons every instruction in flight (a divide
  included), stops retiring and issuing requests, and raises ``core_halted_i`` no later than cycle
  t+2.
* When ``halt`` is high, the core stops at its next instruction boundary, that is after the
  instruction in progress retires, and raises ``core_halted_i``.
* A halted core retires nothing and issues no AXI request. It stays halted until its restart,
  whatever ``abort`` and ``halt`` do.
* A halted core writes each beat's two registers (index 0 writes the PC) and ignores writes to x0.
* On ``restart`` the core leaves the halted state and runs from ``restart_pc`` in the next cycle.
* The core accepts (BREADY and RREADY high) and discards every response owed to it for requests it
  issued before an abort. After the abort of a drain wait it does so while it is halted, without
  waiting for its restart, because the configuration window opens only once those responses have
  been taken (see `Drain handshake and mode change`_).
* At reset the core waits halted until its first restart.

Behavior of the block
~~~~~~~~~~~~~~~~~~~~~

A restore is 16 beats in 16 consecutive cycles. Beat k carries checkpoint word 2k in ``a`` and
word 2k+1 in ``b``, so beat 0 carries the PC and x1 and beat 15 carries x30 and x31. The restart
follows one cycle after the last beat, with ``restart_pc`` equal to the PC of the checkpoint. The
block sends beats only while the core is halted.

The block holds ``halt`` high from the cycle it asks for a halt until the core has raised
``core_halted_i``, and it lowers ``abort`` and ``halt`` of a core no later than the cycle of that
core's restart. It resumes a halted core only with a restart, which may follow a restore or come
alone (for example after the VP that follows a trap).

In lockstep:

* ``abort`` and the beats go to both cores in the same cycles.
* Outside a rollback, ``halt`` toward core 1 is ``halt`` toward core 0 delayed by two cycles, so
  that core 1 stops at the same instruction as core 0.
* Core 1's restart comes two cycles after core 0's, with the same PC, which re-establishes the
  stagger. An error flagged in the cycle of core 0's restart or in the next cycle withholds core
  1's restart and starts the restore again (see `Recovery`_). File 0 supplies both cores.

START boots every core of the mode: beats with zeros in x1 to x31 and the boot address as PC,
then the restart at the boot address. The same values are written into the checkpoint. In
lockstep both cores boot from BOOT_ADDR0.

Errors
------

Every error is classed by whether it hit open (unvalidated) or validated data or state. The
entries of an epoch that a VP has closed are validated data, also in the cycles in which their
stores are still landing (see `Journal errors at a VP`_).

.. list-table:: Error outcomes
   :header-rows: 1
   :widths: 40 30 30

   * - Error (cause code)
     - In open data or state
     - In validated data or state
   * - Commit mismatch (1), AXI request mismatch (2), lockstep only
     - Rollback
     - Not applicable
   * - Core parity input (3)
     - Rollback
     - Not applicable
   * - Pending-store check (4)
     - Rollback
     - Not applicable
   * - Journal ECC, single bit (5)
     - Rollback
     - Corrected and logged
   * - Journal ECC, double bit (6)
     - Rollback
     - Escalation
   * - Tag check (7)
     - Rollback
     - Tag repair, or escalation if the repair decode is uncorrectable
   * - Checkpoint ECC (8)
     - Scrub correction of a single error in a log slot, rollback on a double error
     - Correction of a single error, escalation on a double error
   * - Journal state cross-check (9), including a load lookup that finds more than one newest
       validated entry of its word
     - Escalation
     - Escalation
   * - SLVERR or DECERR on a drain write (10)
     - Not applicable
     - Logged, interrupt, entry freed
   * - Rollbacks and restore restarts of one epoch above RETRY_LIMIT (11)
     - Escalation
     - Not applicable
   * - Any error after a trap or SYSTEM commit, before its VP (12)
     - Escalation
     - Not applicable
   * - Device replay mismatch (13)
     - Rollback
     - Not applicable

The error flag of an error is the cycle in which the block detects it. A SLVERR or DECERR on a
drain write (cause 10) is flagged three cycles after its B handshake. A parity input that is
high in cycle t is flagged together with the commit record that the core presents in cycle t,
that is, in the cycle in which that record reaches the aligned stream (t+1, or t+3 for core 0 in
lockstep). No VP of the context can be taken in that cycle, so the record of cycle t always
belongs to the epoch that the error discards. A parity input is flagged in this way during a
rollback as well, although the commit records are then ignored, so a parity input held high
gives one error in every cycle.

Journal errors at a VP
~~~~~~~~~~~~~~~~~~~~~~

A tag error (cause 7), or a journal ECC error (causes 5 and 6) that a load finds, is flagged in
the cycle after the tag check or decode that finds it. It is classed by the epoch that holds the
entry in that flag cycle. For a VP of a context taken in cycle t, the entries of the closing epoch
are validated data from cycle t+1 on. This also holds while the journal still waits for stores of
the closing epoch to land (see `Conditions`_), so in those cycles an entry counts as validated
data before it is marked validated.

An error found in an entry of the closing epoch in cycle t or later therefore has the outcome of
the validated column of the table above:

* a single ECC error is corrected and logged, and the load or drain uses the corrected word,
* a double ECC error escalates with cause 6,
* a tag error is repaired and logged with cause 7, or escalates with cause 7 when the repair
  decode is uncorrectable.

Such an error never starts a rollback and is never counted toward RETRY_LIMIT, so with
RETRY_LIMIT at 0 a correctable error in the closing epoch is corrected and does not escalate. An
error found in an open entry in cycle t-1 is flagged in cycle t, which keeps the VP from being
taken in that cycle, so the error rolls the epoch back. A tag check that fails in an open entry
in cycle t itself also keeps the VP of cycle t from being taken (see `Tag errors`_), so a tag
error is found in the closing epoch only from cycle t+1 on. A store of the closing epoch never reads
the SRAM word of an entry after the VP, so the insert decode never finds an error in the closing
epoch, and the drain reads only entries that have been marked validated.

Tag errors
~~~~~~~~~~

The tag of every written entry is checked in every cycle: its word address, mask and device flag
are encoded again and compared with its 7 check bits. Any difference is a tag error (cause 7).
The columns of the 35 info bits are the constant table ``HsiaoTagColumns`` of ``srr_hsiao_pkg``,
with the device flag at info bit 0, the mask at bits 4:1 and the word address at bits 34:5, and
check bit k has the column with only bit k set. One or two flipped bits anywhere in the 42 tag
bits therefore always give a tag error.

While any entry of a ring fails its tag check, the ring takes no request from the ports and
hands no load to forwarding, because the address compare and the lane selection would use the
flipped tag. This holds for entries of every epoch.

A tag error in an open entry is flagged in the cycle in which the flipped tag is first checked,
and it is reported in each cycle until the rollback discards the entry. A VP of the context in
that first cycle is therefore not taken (see `Conditions`_), and the open epoch rolls back with
the entry in it. A store that coalesces into the entry before the discard writes its fields and
check bits again, which ends the report early. The store keeps the entry it chose at its decision,
so a store that decided before the upset lands in the entry of its own word, and the epoch is
still rolled back. In the same way, a store that decided to allocate lands in its new entry even
when the flipped tag of another open entry now holds the store's word. Two open entries then hold
that word until the rollback discards both. The flipped entry fails its tag check in every one of
those cycles, so no load of the ring is looked up in between. A load of that word that the core
presents in that window waits in the core-port queue or in the journal's match stage until the
rollback squashes it, and the port answers it before the restart with no meaning, like every load
of the discarded epoch. If the error escalates instead, the squash of the escalated context
answers it in the same way. The load reads no journal entry and no memory, and it adds no error
report of its own.

A tag error in validated data, that is, in a validated entry or in an entry of the closing epoch
(see `Journal errors at a VP`_), starts the tag repair. The repair decodes the entry with the
(75,67) journal code, taking the word address, mask and device flag from the tag flops and the data
and check bits from the SRAM word. The tag's own check bits are not part of that code word. A store
of the closing epoch can still land in an entry that is being repaired. If it lands before the
repair reads the SRAM word, the repair decodes the landed word. If it lands later, its fields and
check bits are kept, nothing is written back, and the outcome of the decode of the older word is
reported as in the table below. If the repair is busy with another entry, or its last outcome still
waits to be reported, when such a store lands, the repair does not read the entry. The landing has
already written correct fields and check bits, because the store made its coalesce decision before
the VP and so before the upset. The error is then reported as a corrected tag error with the entry's
address, after the outcome that waits, and it is logged and counted like the clean decode of the
table below. From that landing until the outcome that waits has been reported, no other store lands
in the journal.

.. list-table:: Tag repair outcome in a validated entry
   :header-rows: 1
   :widths: 45 55

   * - Flipped tag bits
     - Outcome
   * - Check bits only (one or two)
     - Clean decode. The fields are written back with new check bits, and cause 7 is logged as
       corrected with the entry's address.
   * - One field bit, with or without one check bit
     - Corrected decode. The corrected fields are written back with new check bits, and cause 7
       is logged as corrected with the corrected address.
   * - Two field bits
     - Uncorrectable decode. The tag is left as it is, and cause 7 escalates with the address
       held in the tag flops.
   * - Any, in a closing entry that a store rewrites while the repair works on another entry or
       its last outcome waits
     - No decode and no write-back. Cause 7 is logged as corrected with the entry's address.

A flipped bit of the entry's SRAM word adds to the flipped field bits, so one flipped field bit
together with one flipped SRAM bit also escalates.

Retry limit
~~~~~~~~~~~

Each context counts the rollbacks of its current epoch and the restarts of their restores. The
count starts from zero at every VP and at START and RESUME. An error that starts a rollback adds
one, and so does an error that starts the restore again (see `Recovery`_). An error flagged while
the context aborts, from the cycle after the flag of its rollback until the restore begins, is
not counted, because the abort already discards the epoch. A single upset that is reported in
several cycles (a tag error of an open entry is reported until the discard) is therefore counted
once. For a tag error of an open entry this holds because the journal applies the discard in the
first cycle of the abort, so the last report of the entry comes in the second cycle of the abort,
and an abort lasts at least two cycles. The journal holds a discard back only while an epoch close
of the context waits for its stores to land, and no open entry exists then. Since the upset keeps
the VP from being taken both in the cycle it is first checked and in the cycle it is flagged, the
close cannot begin between the upset and the discard. An error that would roll back or restart the
restore when the count already equals RETRY_LIMIT escalates instead and is logged with cause 11.
With RETRY_LIMIT at 0 every such error escalates.

An error that persists, such as a parity input held high, is flagged in every cycle and escalates
on the (RETRY_LIMIT + 1)-th counted error. Its first flag starts the rollback, and ``abort``
rises in the next cycle. The context stays in the abort for at least two cycles and until every
core of the context has raised ``core_halted_i``. In lockstep it also stays until the cores have
been halted for three cycles of the abort, because core 0's last records and their parity
inputs are then still in the stagger line. An error flagged with those records belongs to the
discarded epoch, so it falls inside the abort. The restore begins in the cycle after the abort.
From then on the error of every cycle restarts the restore and adds one to the count, and no
core is restarted. For RETRY_LIMIT = R, the escalation flag (see `Escalation`_) therefore comes
this many cycles after the first flag, with the core bounds of `Requirements on the core`_:

.. list-table:: Escalation of an error flagged in every cycle, in cycles after the first flag
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - RETRY_LIMIT
     - Split, at most
     - Split, cores halt one cycle after ``abort`` rises
     - Lockstep, at most
     - Lockstep, cores halt one cycle after ``abort`` rises
   * - 0
     - 0
     - 0
     - 0
     - 0
   * - R of 1 or more
     - R + 3
     - R + 2
     - R + 5
     - R + 4
   * - 3
     - 6
     - 5
     - 8
     - 7

Every flagged error of a context that runs, aborts or restores stops the drain in its own cycle.
An AW already on its way to the memory port may still be presented in the flag cycle, and no new
AW is presented in the cycle after it.

Trap and SYSTEM window
~~~~~~~~~~~~~~~~~~~~~~

CSR state is outside the checkpoint, so an epoch that holds a trap or SYSTEM instruction cannot be
executed again. An error that would roll back escalates instead (cause 12) if either core of the
context has retired a trap or SYSTEM instruction since the VP that the rollback would return to.
The records counted are those of the open epoch by the rules of `Epoch membership`_, together
with every record that a core of the context presents after the error until it has raised
``core_halted_i``. Records still in the stagger line when the abort takes effect count as well.

Recovery
~~~~~~~~

A rollback of a context runs as follows. The block registers the error, raises ``abort`` toward
the context's cores, discards the open epoch (the open journal entries and the checkpoint log),
drops every request of the open epoch in the core-port queue, the insert pipeline and the
in-flight store table, squashes its loads in flight, clears the pending-store queue, streams the
restore, and restarts the cores. Stores of a closing epoch that are still landing (see
`Conditions`_) are not part of the open epoch and are kept. The drain keeps running during the
whole rollback, apart from a pause of one cycle when the error is reported.

From the cycle after ``abort`` rises until the restart of each core, the core's port:

* accepts every request of its own core at once, whatever the journal space or a deferral hold,
  and answers it with no side effect, and
* still answers every read or write that it accepted before the rollback, before the restart.

In lockstep, core 1's port first sends core 1 the responses that it is still owed, and once core 1
has taken them the port accepts core 1's requests at once. A B or R beat already presented to a
core is held unchanged until its handshake, as AXI4 requires.

The response code and read data of these answers carry no meaning, and the core discards them.
The commit records of the context, those still in the stagger line included, are ignored. The
memory read of a squashed load is handled as in `Reads`_. A device read already issued is not
squashed (see `Device loads`_).

From the error flag to the restart of the last core of the context takes 48 cycles or fewer,
whatever the drain backlog. An error of the context that would roll back and is flagged during the
restore (a parity input of one of its cores, for example) starts the beats again without a new
abort, and the 48-cycle bound then runs from that latest flag. Such an error flagged in the restart
cycle of the last core (split mode), or from core 0's restart to core 1's restart (lockstep), aborts
the cores again, withholds core 1's restart if it is still to come, and starts the restore again. It
counts toward RETRY_LIMIT like any restart of the restore and is not counted in CNT_RB_*, and
recovery ends within 48 cycles of its flag. An error flagged after the restart of the last core
starts a new rollback. A single error in the checkpoint stream is corrected on the fly, and a double
error escalates.

Escalation
~~~~~~~~~~

On escalation the block stops the drain, aborts and halts both cores, reports the address and
cause to the error log, and raises ``reset_request_o`` and the ESCALATION interrupt, holding both
until reset. The log takes the escalation only when it holds no earlier error (see Error log in
the register description).

The escalation flag is the cycle in which the block decides the escalation, which is the cycle
before ``reset_request_o`` rises. After the flag no new AW is presented on the memory port. This
holds for an AWVALID that would rise and for an AW that would follow an accepted one with AWVALID
staying high. The AW presented in the flag cycle and every write that memory has already accepted
complete with all their W beats and their B, as AXI4 requires. No W beat of a write whose AW is
held back reaches memory. Every beat of a write is decoded before its AW is presented, so an
uncorrectable word never reaches memory.

The flag follows the detection of the error as listed below. For a trap or SYSTEM record retired
during the abort of a rollback, the escalation is known only when the record arrives. The writes
drained between the rollback's flag and that cycle carry validated data that the error did not
touch.

.. list-table:: Escalation flag by error source
   :header-rows: 1
   :widths: 60 40

   * - Source
     - Escalation flag
   * - Parity input, commit compare, AXI request compare, pending-store check
     - The error flag (see `Errors`_)
   * - Journal insert decode, tag parity check, load decode, checkpoint scrubber and restore
       stream
     - One cycle after the decode or check
   * - Drain decode, tag repair decode, journal state cross-check
     - Two cycles after the decode or check
   * - Retry limit or trap window, on an error that would roll back
     - The flag of that error as above
   * - Trap or SYSTEM record retired while the context aborts
     - The cycle after the core presents the record on its commit port

After escalation the journal is frozen, and both ports answer as in `Requests while a context
does not run`_. The drain still takes the B response of every write that memory has accepted, and
the journal frees the entries of that write, also after a tag repair whose decode was
uncorrectable.

Requests while a context does not run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A context does not run while it is HALTED after reset, while it waits for its drain after the
drain VP of a DRAIN handshake, while it is DRAINED, and while it is ESCALATED. The context state
field reads DRAINING both while the context halts for the handshake, when it still runs, and
while it waits for its drain. The cores of a context that does not run are halted and should
issue nothing. If a request arrives on a port of such a context all the same, the port accepts it
and answers it with no side effect, as during a rollback. The port keeps answering this way after
START or RESUME, while the context restores, until its own core restarts, so a request accepted
in the access phase of the command is answered before that restart. In lockstep core 1 restarts
two cycles after core 0 and is answered by port 1 until then. The answer to such a request is
lost if the core has not taken it when the mode changes.

An error of such a context that would roll back in a running context (a parity input, a commit or
AXI request mismatch, for example) is logged and counted in ERR_COUNT and has no other effect. It
starts no rollback, is not counted toward RETRY_LIMIT and does not stop the drain, because the
context has no open epoch and each of its cores is restored from its checkpoint before it runs
again. A parity input held high while a context waits for its drain therefore leaves the drain
running, and STATUS.DRAINED rises as usual. An error in validated data is handled as in `Errors`_
in every state.

Checker self-test
-----------------

Before the first START, with the cores halted and the journal empty, you can put the checkers in
self-test (CTRL.SELFTEST). The Hsiao decoders of each code, the lockstep commit comparator and
the AXI request compare then take their inputs from the self-test registers instead of the live
paths. A pattern is encoded, up to two bit positions are flipped, and the result is broadcast to
every decoder instance of that code. Each comparator gets a pattern and the same pattern with one
chosen bit flipped. Each checker's verdict (error class, syndrome, corrected data match, mismatch
flag) is captured in its result register and does not trigger recovery. The decoder and
comparator instances are the ones that serve the live paths, so the self-test exercises the logic
that runs. The registers are described in the register description (Self-test).

The tag checkers of the journal entries (`Tag errors`_) read only the tag flops of their own
entry, so no self-test word is multiplexed in front of them. A tag self-test run tests them
instead. It writes chosen tags into every entry in turn through the write path that an insert
uses, and reads the verdict of each entry through the reduction that reports a real tag error.
The run is described in the register description (Tag checker self-test).

Requests that meet
------------------

.. list-table:: Outcome of requests on one address or resource
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A store and a load of one core to one word, presented in the same cycle
     - The store is accepted first and the load in a later cycle. The load returns the stored
       bytes.
   * - A store followed in the next cycle by a load of the same word
     - The load returns the stored bytes (from the in-flight store table).
   * - Two partial stores of one core to one word, one cycle apart
     - Both coalesce into one entry in order. The later store's bytes win where they overlap and
       no byte of the earlier one is lost.
   * - A load needing bytes from the open epoch, a validated entry and memory
     - Each lane takes the newest byte, by the priority in `Loads`_.
   * - A load needing two entries in the same bank
     - One extra cycle of latency. The data is the same.
   * - A load of a word whose validated entry is being drained
     - The entry answers until its B response frees it. Once freed, memory holds the value.
   * - A lane whose newest store lies in an older validated entry than the newest validated match
     - The load waits until the older entry drains, then reads memory.
   * - Stores of core 0 and core 1 to one word in split mode
     - The order at memory is free. Each core's loads see its own store until it drains.
   * - A store accepted in the cycle of a VP
     - The store belongs to the next epoch.
   * - An error flagged in the cycle of a VP
     - The error wins. No VP is taken and the epoch is discarded.
   * - Two errors of one context in the same cycle
     - One rollback or one escalation. Escalation wins. The log keeps one of them (see Error log
       in the register description).
   * - An error of either context flagged while a rollback aborts
     - The log keeps the rollback's report, with cause 12 if the abort escalates through a trap
       or SYSTEM record (see Error log in the register description).
   * - An error during a restore
     - The beats start again without a new abort. Recovery ends 48 cycles or less after the
       latest flag.
   * - An error in the restart cycle of the last core (split), or from core 0's restart to core
       1's restart (lockstep)
     - The cores are aborted again, core 1's restart is withheld if it is still to come, and the
       restore starts again. Recovery ends 48 cycles or less after that flag (see `Recovery`_).
   * - Any store after an accepted device store of the same context, same epoch
     - Held at AWREADY until the VP, then stored into the next epoch. A second device store to
       the same word reaches the device after the first, and both reach it once.
   * - A device load while the context has journal entries or writes outstanding
     - The load is held until the VP has been taken and the journal of the context is empty.
   * - A device read outstanding at a rollback
     - The response fills the replay entry. The re-executed load is answered from it, and the
       device is read once.
   * - A VP between the issue of a device read and the load's commit
     - The replay entry is kept. A later rollback still answers the re-executed load from it.
   * - A rollback after a device load's commit, before the next VP
     - The re-executed load is answered from the replay entry, and the device is read once.
   * - A device load while the replay entry has answered and waits for its VP
     - The load raises the device trigger and goes to the device after the VP that releases the
       entry.
   * - A load or store accepted before a rollback and not yet answered
     - Answered before the restart with no meaning, and discarded by the core.
   * - A full journal while memory stalls
     - The core is held at AWREADY. Nothing is lost or reordered when memory resumes.
   * - SLVERR on a drain write
     - The entries of that write are freed, the error is logged and counted, the interrupt status
       is set. Later writes drain as usual.
   * - A drain, a load lookup and an insert on one SRAM bank in one cycle
     - The bank serves one access per cycle. The order of service is free, but the drain is
       never starved while the journal is full, and no result changes.
   * - A tag check error in a validated entry while loads, stores and the drain use its ring
     - The ring's requests wait until the tag has been repaired, and so does the freeing of any
       of its entries by a B response, so BREADY of the memory port may stay low for a few
       cycles. No result changes. An entry freed in the cycle of the upset is not repaired.
   * - A tag check error in an open entry while loads and stores use its ring
     - The ring's requests wait until the rollback has discarded the entry. No result changes.
   * - An ECC or tag error in an entry of the closing epoch, 1 or 2 cycles after the VP, while
       its stores are still landing
     - Handled as an error in validated data (see `Journal errors at a VP`_). Nothing rolls
       back.
   * - A store of the closing epoch that lands in an entry whose tag fails its check while the
       repair works on another entry
     - The landing rewrites the tag. The error is logged and counted as a corrected tag error
       with the entry's address (see `Tag errors`_).
   * - A write to an RWC register outside the configuration window
     - PSLVERR. The register keeps its value.
   * - COMMAND.DRAIN during a rollback
     - The rollback completes first, then the handshake proceeds.
   * - An APB write to a status bit or counter and a hardware event on it
     - An event flagged in the setup cycle of the write leaves a status bit set and is not counted
       by the cleared counter. The other cycles are given in the introduction of the register
       description.

Registers
---------

The APB4 registers, their access rules and their timing against the events that they count,
log or flag are specified in the register description (``doc/registers.rst``).

Verification observation points
-------------------------------

A testbench drives and observes the ports above. In addition it may observe two epoch events
inside the block by hierarchical reference and force the tag check output of one journal entry,
and it may reference no other internal signal:

.. list-table:: Observation points
   :header-rows: 1
   :widths: 45 55

   * - Signal
     - Meaning
   * - ``u_sequencer.seq_journal_validate_o[ctx]``
     - A VP of context ctx in this cycle
   * - ``u_sequencer.seq_journal_discard_o[ctx]``
     - A rollback of context ctx in this cycle (its open epoch is discarded)

The rules of `Epoch membership`_ tie these events to the stores and commit records seen at the
ports. A validate and a discard never come together for one context.

To model a stuck tag checker, a testbench may force ``u_journal.u_tags.g_check[i].entry_error``,
the check output of journal entry i (0 to JournalDepth - 1), to 0 or to 1. The signal is 1 when
the entry is written and its tag fails the check of `Tag errors`_. Force it only while
CTRL.SELFTEST is 1 and release it before you clear CTRL.SELFTEST, because outside self-test it
reports tag errors to the sequencer. Tag checker self-test in the register description gives the
result that a run then shows.
