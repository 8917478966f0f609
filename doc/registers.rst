Sioule-RRU register description
===============================

The register block is an APB4 slave with a 12-bit address space and 32-bit registers. Every
transfer whose setup phase comes after reset completes with no wait states, the first cycle
after reset included. PREADY is low while the block is in reset, and a transfer that is already
in its access phase when reset ends gets one wait state. You address registers by byte offset,
and every offset is a multiple of 4. The C header ``sw/srr_regs.h`` gives the same offsets and
fields.

The block answers PSLVERR, and changes nothing, for any of the following transfers:

* an address that is not in the map below, or an address with bits 1:0 not zero,
* a write whose PSTRB is not ``4'b1111``,
* a write to a read-only register (every RO register below, except the counters),
* a write that the rules of the register break (an interval out of range, a configuration write
  outside the configuration window, an illegal command).

Reads never fail on a mapped address. PPROT is ignored. A read of a write-only field returns 0.

A read returns the state of the cycle of its setup phase. A write takes effect at the end of its
access phase, and it meets an event that the block flags in its setup cycle. A counter is then
cleared and does not count that event, a cleared error log takes that error, and a status bit
stays set. An event flagged earlier is cleared by the write, and one flagged in the access cycle or
later comes after it. The DRAINED event falls in the cycle before STATUS.DRAINED first reads 1.

Access types used in the tables:

===== ===========================================================================
Type  Meaning
===== ===========================================================================
RW    Read and write.
RWC   Read and write, but only inside the configuration window (see below).
RO    Read only. A write gets PSLVERR.
W1C   Read, and write 1 to clear. Writing 0 has no effect.
WP    Write-only pulse. The bit acts for one cycle and reads as 0.
CNT   Read-only counter. A write of any value clears it to 0 (no PSLVERR).
===== ===========================================================================

Register map
------------

====== ==================== ====== ============ ================================================
Offset Name                 Access Reset        Description
====== ==================== ====== ============ ================================================
0x000  ID                   RO     0x5352_0100  Block identifier and version
0x004  CTRL                 RWC    0x0000_0000  Mode and self-test enable
0x008  COMMAND              WP     0x0000_0000  Start, drain request, resume, force VP
0x00C  STATUS               RO     0x0000_0000  Mode, context states, drained, escalated
0x010  INTERVAL             RWC    0x0000_0100  Checkpoint interval in retired instructions
0x014  WATERMARK            RW     0x0000_0060  Early-validation watermark in journal entries
0x018  RETRY_LIMIT          RW     0x0000_0003  Rollbacks allowed per epoch
0x01C  OCCUPANCY            RO     0x0000_0000  Journal entries in use now (both rings)
0x020  BOOT_ADDR0           RW     0x0000_0000  Boot address of core 0
0x024  BOOT_ADDR1           RW     0x0000_0000  Boot address of core 1
0x040  REGION0_BASE         RWC    0x0000_0000  Device region 0, first page
0x044  REGION0_SIZE         RWC    0x0000_0000  Device region 0, size in pages
0x048  REGION1_BASE         RWC    0x0000_0000  Device region 1, first page
0x04C  REGION1_SIZE         RWC    0x0000_0000  Device region 1, size in pages
0x050  REGION2_BASE         RWC    0x0000_0000  Device region 2, first page
0x054  REGION2_SIZE         RWC    0x0000_0000  Device region 2, size in pages
0x058  REGION3_BASE         RWC    0x0000_0000  Device region 3, first page
0x05C  REGION3_SIZE         RWC    0x0000_0000  Device region 3, size in pages
0x080  ERR_INFO             RO/W1C 0x0000_0000  First logged error: valid, cause, context, syndrome
0x084  ERR_ADDR             RO     0x0000_0000  First logged error: address
0x088  ERR_COUNT            CNT    0x0000_0000  Cycles with at least one error reported
0x090  IRQ_STATUS           W1C    0x0000_0000  Interrupt causes
0x094  IRQ_ENABLE           RW     0x0000_0010  Interrupt enables
0x100  ST_J_PATTERN0        RW     0x0000_0000  Journal-code self-test info bits 31:0
0x104  ST_J_PATTERN1        RW     0x0000_0000  Journal-code self-test info bits 63:32
0x108  ST_J_PATTERN2        RW     0x0000_0000  Journal-code self-test info bits 66:64
0x10C  ST_J_FLIP            RW     0x0000_0000  Journal-code flip positions and enables
0x110  ST_C_PATTERN         RW     0x0000_0000  Checkpoint-code self-test data
0x114  ST_C_FLIP            RW     0x0000_0000  Checkpoint-code flip positions and enables
0x118  ST_CMP_PATTERN       RW     0x0000_0000  Comparator self-test pattern
0x11C  ST_CMP_FLIP          RW     0x0000_0000  Comparator flip position and enable
0x120  ST_REQ_PATTERN       RW     0x0000_0000  Request compare self-test pattern
0x124  ST_REQ_FLIP          RW     0x0000_0000  Request compare flip position and enable
0x140  ST_J_RESULT0..7      RO     0x0000_0000  Journal-code decoder results, 8 slots, stride 4
0x160  ST_C_RESULT0..7      RO     0x0000_0000  Checkpoint-code decoder results, 8 slots, stride 4
0x180  ST_CMP_RESULT        RO     0x0000_0000  Comparator result
0x184  ST_REQ_RESULT        RO     0x0000_0000  Request compare result
0x188  ST_TAG_COMMAND       WP     0x0000_0000  Tag checker self-test start
0x18C  ST_TAG_STATUS        RO     0x0000_0000  Tag checker self-test progress and result
0x200  CNT_COMMIT0          CNT    0x0000_0000  Aligned commits of context 0
0x204  CNT_COMMIT1          CNT    0x0000_0000  Aligned commits of context 1
0x210  CNT_VP_INTERVAL      CNT    0x0000_0000  VPs by the interval trigger
0x214  CNT_VP_WATERMARK     CNT    0x0000_0000  VPs by the watermark trigger
0x218  CNT_VP_DEVICE        CNT    0x0000_0000  VPs by a device load or store
0x21C  CNT_VP_SYSTEM        CNT    0x0000_0000  VPs by a trap or SYSTEM commit
0x220  CNT_VP_DRAIN         CNT    0x0000_0000  VPs by the drain handshake
0x224  CNT_VP_FORCE         CNT    0x0000_0000  VPs forced by COMMAND.FORCE_VP
0x244  CNT_RB_COMMIT        CNT    0x0000_0000  Rollbacks, commit mismatch (cause 1)
0x248  CNT_RB_AXI           CNT    0x0000_0000  Rollbacks, AXI request mismatch (cause 2)
0x24C  CNT_RB_PARITY        CNT    0x0000_0000  Rollbacks, core parity input (cause 3)
0x250  CNT_RB_STORE         CNT    0x0000_0000  Rollbacks, pending-store check (cause 4)
0x254  CNT_RB_JSINGLE       CNT    0x0000_0000  Rollbacks, single ECC error in open entry (cause 5)
0x258  CNT_RB_JDOUBLE       CNT    0x0000_0000  Rollbacks, double ECC error in open entry (cause 6)
0x25C  CNT_RB_TAG           CNT    0x0000_0000  Rollbacks, tag check in open entry (cause 7)
0x260  CNT_RB_CHECKPOINT    CNT    0x0000_0000  Rollbacks, checkpoint log ECC (cause 8)
0x274  CNT_RB_REPLAY        CNT    0x0000_0000  Rollbacks, device replay mismatch (cause 13)
0x280  CNT_CORRECTED        CNT    0x0000_0000  Cycles with a corrected error in validated data
0x284  CNT_UNCORRECTABLE    CNT    0x0000_0000  Cycles with an uncorrectable error
0x288  CNT_SLVERR           CNT    0x0000_0000  SLVERR or DECERR responses on drain writes
0x28C  CNT_FULL_STALL0      CNT    0x0000_0000  Cycles core 0 was held for lack of journal space
0x290  CNT_FULL_STALL1      CNT    0x0000_0000  Cycles core 1 was held for lack of journal space
0x294  PEAK_OCCUPANCY       CNT    0x0000_0000  Highest journal occupancy seen
====== ==================== ====== ============ ================================================

Configuration window
--------------------

The mode, the interval and the device regions (the RWC registers) can only change while every
core is halted. That is the case before the first START after reset, and while STATUS.DRAINED
is 1. A write to an RWC register at any other time gets PSLVERR and leaves the register as it
was, even if the written value equals the old one. WATERMARK, RETRY_LIMIT, BOOT_ADDR0/1, the
interrupt enables and the self-test registers can be written at any time.

A typical mode change therefore runs as follows: write COMMAND.DRAIN, wait until STATUS.DRAINED
is 1 (or take the DRAINED interrupt), write CTRL, INTERVAL and the regions, then write
COMMAND.RESUME.

Control and status
------------------

**CTRL (0x004)**

===== =========== ====== =====================================================================
Bits  Field       Reset  Description
===== =========== ====== =====================================================================
0     MODE        0      0 lockstep, 1 split
1     SELFTEST    0      1 puts the checkers in self-test (only before the first START)
31:2  reserved    0      Write 0, read 0
===== =========== ====== =====================================================================

A write that sets SELFTEST after the first START gets PSLVERR, and so does any write to CTRL
while a tag self-test run is in progress (ST_TAG_STATUS.BUSY). While SELFTEST is 1 the Hsiao
decoders, the lockstep commit comparator and the AXI request compare take their inputs from the
self-test registers, their verdicts are captured in the result registers, and no error from them
reaches recovery.

**COMMAND (0x008)**

===== =========== =========================================================================
Bit   Field       Legal when
===== =========== =========================================================================
0     START       Before the first START, with CTRL.SELFTEST at 0
1     DRAIN       After START, not escalated, no drain request outstanding
2     RESUME      STATUS.DRAINED is 1 and not escalated
3     FORCE_VP    After START, not escalated, no drain request outstanding
31:4  reserved    Write 0
===== =========== =========================================================================

A write must set exactly one bit. A write with no bit, more than one bit, a reserved bit, or a
bit that is not legal at that moment gets PSLVERR and has no effect. A drain request is
outstanding from the DRAIN write until the RESUME write.

START loads every core of the mode with zeros in x1 to x31 and its boot address as PC, writes
the same state into the checkpoint and lets the cores run. In lockstep both cores start at
BOOT_ADDR0. DRAIN makes every context of the mode take a VP, halts its cores, and waits until
the journal is empty, every drain write has its B response and the cores have taken every
response their ports owe them. STATUS.DRAINED then rises.
RESUME restores every core from its checkpoint in the mode that CTRL.MODE now holds and
restarts it. Entering lockstep restores both cores from the checkpoint of core 0. FORCE_VP
raises the force trigger of every context of the mode. The trigger stays pending until that
context takes its next VP, and a rollback does not clear it.

**STATUS (0x00C)**

====== ============ ======================================================================
Bits   Field        Description
====== ============ ======================================================================
0      MODE         CTRL.MODE (0 lockstep, 1 split), so in the configuration window it shows
                    the mode that RESUME enters
1      DRAINED      The drain handshake has completed and RESUME has not been written
2      ESCALATED    Escalation happened; holds until reset, as does the reset request
3      STARTED      START has been written since reset
4      DRAIN_REQ    A drain request is outstanding
10:8   CTX0_STATE   State of context 0
14:12  CTX1_STATE   State of context 1. It reads HALTED in lockstep and ESCALATED after an
                    escalation.
31:15  reserved     Read 0
====== ============ ======================================================================

Context state codes:

===== ============ ===================================================================
Code  Name         Meaning
===== ============ ===================================================================
0     HALTED       Waiting for START after reset
1     RUNNING      Cores of the context run
2     ABORTING     Rollback started, waiting for the abort acknowledge
3     RESTORING    Restore beats under way (boot, rollback or resume)
4     DRAINING     Drain request seen, context halting or journal draining
5     DRAINED      Context halted at a VP with its journal empty
6     ESCALATED    Context stopped by escalation
===== ============ ===================================================================

After a COMMAND.DRAIN write, the state of a running context reads RUNNING until the third cycle
after the access phase of the write, and DRAINING from that cycle on.

Epoch parameters
----------------

**INTERVAL (0x010)**, bits 10:0. A VP is triggered when the number of aligned retired
instructions of a context since its last VP reaches INTERVAL. Legal values are 16 to 1024. A
write of any other value gets PSLVERR. Bits 31:11 read 0.

**WATERMARK (0x014)**, bits 7:0. The watermark trigger of a context is raised when its ring
holds at least WATERMARK entries (WATERMARK/2, rounded down, per ring in split mode) and its open
epoch is not empty. Legal values are 1 to 128, other values get PSLVERR. A threshold above the
size of the ring, which a JournalDepth below 128 gives, acts as the ring size, so the trigger is
raised at the latest when the ring is full.

**RETRY_LIMIT (0x018)**, bits 3:0. A context may roll back the same epoch, or restart its
restore, RETRY_LIMIT times in all. The next error of that epoch that would roll back or restart
the restore escalates and is logged with cause 11 (retry limit). With 0 every such error
escalates. A VP starts a new count (see Retry limit in the interface specification).

**OCCUPANCY (0x01C)**, bits 7:0, the number of occupied journal entries of both rings in the
previous cycle.

**BOOT_ADDR0/1 (0x020, 0x024)**, bits 31:2. Bits 1:0 read 0 and ignore writes. Each value is used
at START only.

Device regions
--------------

Region n covers the 4 KiB pages from REGIONn_BASE.PAGE to REGIONn_BASE.PAGE + REGIONn_SIZE.PAGES
minus one. An address belongs to a device region when its page lies in any enabled region. A
region with size 0 is off. You must keep BASE + SIZE at or below 2^20.

============= ====== ========= ================================================================
Register      Bits   Field     Description
============= ====== ========= ================================================================
REGIONn_BASE  31:12  PAGE      First page (address bits 31:12); bits 11:0 read 0
REGIONn_SIZE  19:0   PAGES     Number of pages; 0 turns the region off; bits 31:20 read 0
============= ====== ========= ================================================================

Error log
---------

The log holds the first error reported since it was last cleared. It is filled from every
error that the sequencer reports, whether it is corrected, rolled back, logged only or
escalated. When several errors arrive in the same cycle, the log takes the one that escalates,
else one that rolls back, else one of the others. Among equal ones context 0 comes first, and
which unit's report is taken among those is not specified. An error that exceeds the retry
limit is logged with cause 11, and an error inside the trap or SYSTEM window with cause 12,
each with the address and syndrome of the original report.

The log is filled in the order of the error flags. The report that starts a rollback is held
until the abort ends and is logged then, because a trap or SYSTEM record that a core of the
context retires during the abort still turns the rollback into an escalation with cause 12 (see
Trap and SYSTEM window in the interface specification). ERR_INFO.VALID therefore rises at the
end of the abort, not at the error flag. A report that either context flags while a report is
held comes later in flag order, so it is never logged. If you clear the log while a report is
held, the held report is logged when its abort ends.

An escalation does not replace an error that the log already holds or that is held. The log then
keeps the earlier error, because the errors that follow it are often its consequences, and
STATUS.ESCALATED and the ESCALATION interrupt show that the block escalated. The held report of a
rollback whose abort escalates through a trap or SYSTEM record is logged with cause 12, so in that
case the log shows the cause of the escalation. With an escalation of any other source during a
held rollback, the log keeps the rollback's own cause.

**ERR_INFO (0x080)**

====== ============== ==========================================================================
Bits   Field          Description
====== ============== ==========================================================================
3:0    CAUSE          Error cause code (table below)
4      CONTEXT        Context that reported it
5      VALIDATED      1 when the error was in validated data or state
6      UNCORRECTABLE  1 when the error could not be corrected
15:8   SYNDROME       Hsiao syndrome for ECC errors, 0 otherwise
30:16  reserved       Read 0
31     VALID          1 when the log holds an error. W1C: writing 1 clears the whole log and
                      re-arms it. An error flagged in the setup cycle of the clear is logged.
====== ============== ==========================================================================

**ERR_ADDR (0x084)** holds the address of the logged error, as listed below, and 0 where no
address applies.

======================== ===================================================================
Error                    ERR_ADDR
======================== ===================================================================
Commit mismatch          PC of core 0's record of the compared pair, or of core 1's record
                         when core 0 presents none in that pair
AXI request mismatch     Core 0's ARADDR of the compared pair when either core presents
                         ARVALID, else core 0's AWADDR
Pending-store mismatch   Store address of the commit record
Journal and drain errors Byte address of the word
Replay mismatch          Byte address of the word of the re-executed load
======================== ===================================================================

**ERR_COUNT (0x088)** counts cycles in which at least one error was reported. It does not
depend on the log being valid. A report counts in the cycle of its flag, also one that the log
drops because a report is held, and a held report is not counted again when it is logged. A trap
or SYSTEM record that turns a held rollback into an escalation adds no count.

Error cause codes:

===== ====================== ==========================================================
Code  Name                   Source
===== ====================== ==========================================================
1     COMMIT_MISMATCH        Lockstep commit compare
2     AXI_MISMATCH           Lockstep AXI request compare
3     PARITY                 Core parity input
4     STORE_CHECK            Pending-store check
5     JOURNAL_SINGLE         Journal ECC, single bit
6     JOURNAL_DOUBLE         Journal ECC, double bit
7     TAG_PARITY             Journal tag check bits
8     CHECKPOINT_ECC         Checkpoint ECC
9     JOURNAL_STATE          Journal written and validated bits against the pointers
10    DRAIN_RESPONSE         SLVERR or DECERR on a drain write
11    RETRY_LIMIT            Rollbacks and restarts of one epoch above RETRY_LIMIT
12    SYSTEM_WINDOW          Error after a trap or SYSTEM commit, before its VP
13    DEVICE_REPLAY          Re-executed device load does not match the replay entry
===== ====================== ==========================================================

Interrupts
----------

irq_o is high while any bit of IRQ_STATUS is set whose bit in IRQ_ENABLE is also set. A status
bit is set by its event and cleared by writing 1 to it. A bit whose event is flagged in the
setup cycle of the clear stays set.

============ ====== ============ ==============================================================
Bit          Status Enable       Event
============ ====== ============ ==============================================================
0 ROLLBACK   W1C    RW, reset 0  A context started a rollback
1 CORRECTED  W1C    RW, reset 0  A corrected error in validated data
2 DRAIN_ERR  W1C    RW, reset 0  SLVERR or DECERR on a drain write
3 DRAINED    W1C    RW, reset 0  STATUS.DRAINED rose
4 ESCALATION RO     RO, reads 1  Escalation; cannot be cleared or masked, holds until reset
============ ====== ============ ==============================================================

Bits 31:5 of both registers read 0.

Self-test
---------

Self-test runs while CTRL.SELFTEST is 1, before the first START, with the cores halted and the
journal empty. The block encodes the pattern of each code, flips the enabled bit positions of
the code word, and feeds the result to every decoder instance of that code. The lockstep commit
comparator and the AXI request compare each get their own pattern on one side and the same
pattern with the chosen bit flipped on the other. Every decoder and comparator reports into its
own result register.
Results are captured in every cycle while CTRL.SELFTEST is 1 and hold while it is 0. Read them
no earlier than 4 cycles after the access phase of the last write to CTRL or a self-test
register.

Code word bit numbering, as used by the flip positions: the journal code word is the packed
``srr_journal_code_t``, bits 7:0 check and bits 74:8 the 67 info bits (``srr_journal_info_t``:
word address, mask, device flag, data, from the top). The checkpoint code word has bits 6:0 check
and bits 38:7 data. The comparator record is the packed ``srr_commit_t`` (204 bits, bit 0 is the
trap flag), and its bit i is comparator pattern bit i mod 32. The request record has 158 bits.
Bits 155:0 are a request as the packed ``srr_axi_req_t`` (RREADY at bit 0, the AR channel at
57:1, ARVALID at 58, BREADY at 59, the W channel at 96:60, WVALID at 97, the AW channel at
154:98, AWVALID at 155). Bit 156 is the R valid and bit 157 the B valid presented to core 1. Bit
i of the record is request pattern bit i mod 32. Core 0's side of the request compare gets bits
155:0 of the record, and core 1's side gets the record with the chosen bit flipped, response
valids included.

============ ===== ====== =================================================================
Register     Bits  Field  Description
============ ===== ====== =================================================================
ST_J_FLIP    6:0   POS0   First flipped bit (0 to 74)
ST_J_FLIP    7     EN0    Flip POS0
ST_J_FLIP    14:8  POS1   Second flipped bit (0 to 74)
ST_J_FLIP    15    EN1    Flip POS1
ST_C_FLIP    5:0   POS0   First flipped bit (0 to 38)
ST_C_FLIP    7     EN0    Flip POS0
ST_C_FLIP    13:8  POS1   Second flipped bit (0 to 38)
ST_C_FLIP    15    EN1    Flip POS1
ST_CMP_FLIP  7:0   POS    Flipped record bit (0 to 203)
ST_CMP_FLIP  8     EN     Flip POS
ST_REQ_FLIP  7:0   POS    Flipped request record bit (0 to 157)
ST_REQ_FLIP  8     EN     Flip POS
============ ===== ====== =================================================================

A write of a position outside the code word or record gets PSLVERR. Positions equal to each
other with both enables set flip that bit twice, so the word is sent clean. ST_J_PATTERN2 holds
bits 2:0 only, and the unused upper bits of the flip registers read 0.

Result registers (ST_J_RESULTk, ST_C_RESULTk):

====== ============ =========================================================================
Bits   Field        Description
====== ============ =========================================================================
1:0    CLASS        0 clean, 1 corrected, 2 double
2      DATA_MATCH   The info bits at the decoder output, corrected when CLASS is 1, equal the
                    pattern
15:8   SYNDROME     Syndrome (bits 14:8 for the checkpoint code)
====== ============ =========================================================================

ST_CMP_RESULT bit 0 (MISMATCH) is 1 when the comparator reported a difference, and ST_REQ_RESULT
bit 0 (MISMATCH) is 1 when the request compare did.

Result slots and the decoder instances that feed them:

==== ============================== =================================================
Slot ST_J_RESULTk                   ST_C_RESULTk
==== ============================== =================================================
0    Forwarding, bank 0 read        File 0, word a (restore streamer and scrubber)
1    Forwarding, bank 1 read        File 0, word b (restore streamer and scrubber)
2    Drain read-out, bank 0         File 1, word a (restore streamer and scrubber)
3    Drain read-out, bank 1         File 1, word b (restore streamer and scrubber)
4    Journal merge read             not used
5    Journal tag repair             not used
6-7  not used                       not used
==== ============================== =================================================

A slot that is not used reads 0. The restore streamer and the scrubber of a checkpoint file share
one decoder per word, so each of those slots covers both.

The syndrome is the sum of the H-matrix columns of the flipped positions. The columns of the
info bits are the constant tables of ``srr_hsiao_pkg`` (``HsiaoJournalColumns`` and
``HsiaoCheckpointColumns``), and check bit k has the column with only bit k set. CLASS is 1 when
the syndrome equals one column, which is then corrected, and 2 when it is nonzero and equals
none.

The comparator compares the records as it does in lockstep: a difference in the valid flag
(record bit 203, pattern bit 11) is a mismatch, and with both valid flags at 1 so is a difference
in any other bit. With both at 0 the payload is not compared, so a flip of another bit reports
no mismatch.

The request compare also applies its lockstep rule. A flip of AWVALID, WVALID or ARVALID is a
mismatch. A flip in the AW, W or AR channel is a mismatch when that channel's valid is 1 on core
1's side. A flip of BREADY or RREADY is a mismatch when the B or R valid is 1. A flip of the B or
R valid alone reports no mismatch, and neither does a pattern with no flip.

The self-test verdicts never reach the sequencer. They are not logged or counted and raise no
interrupt.

Tag checker self-test
---------------------

You start a run by writing ST_TAG_COMMAND.START while CTRL.SELFTEST is 1 and no run is in
progress. The journal is empty at that point, because it accepts no store before the first START.
The run tests entry 0 first and entry JournalDepth - 1 last, in the same way in both modes. Each
entry is written with 48 tags in consecutive cycles, 37 with a valid check code and 11 with one or
two flipped bits of the 42 tag bits, and then its written flag is cleared. Each tag and the
cleared entry give one verdict. A tag with flipped bits must be reported as a tag error of an open
entry with the word address held in the entry, and a clean tag and the cleared entry must report
no error. An entry fails when any of its 49 verdicts is wrong. The tags are listed in the
architecture description (Checker self-test).

The run takes 49 × JournalDepth + 5 cycles, which is 6,277 cycles at 128 entries and 1,573 at the
layout depth of 32. Counting the access phase of the START write as cycle 0, ST_TAG_STATUS.BUSY is
1 from cycle 1 to cycle 49 × JournalDepth + 5. From the next cycle on BUSY is 0, DONE is 1, and
FAIL, FIRST and COUNT hold the result of the run. During the run they show the entries judged so
far.

A write to ST_TAG_COMMAND gets PSLVERR and has no effect while CTRL.SELFTEST is 0 or a run is in
progress, and so does a write that leaves START at 0 or sets a reserved bit. A write to CTRL
during a run gets PSLVERR, so the block stays in self-test and COMMAND.START stays illegal until
the run ends. The other self-test registers can be written during a run, and the decoder and
comparator self-test goes on as before. Each START clears DONE, FAIL, FIRST and COUNT.

While CTRL.SELFTEST is 1 no journal error reaches the sequencer, so a run logs, counts and
interrupts nothing, and its verdicts are seen only in ST_TAG_STATUS. A run does not move the ring
pointers or access the journal SRAM, and OCCUPANCY and PEAK_OCCUPANCY stay 0. When it ends no
entry is written or validated, and the journal is empty as before the run. You can then clear
CTRL.SELFTEST and write COMMAND.START.

**ST_TAG_COMMAND (0x188)**

===== ========= ===============================================================
Bit   Field     Description
===== ========= ===============================================================
0     START     Start a tag self-test run (write-only pulse, reads 0)
31:1  reserved  Write 0
===== ========= ===============================================================

**ST_TAG_STATUS (0x18C)**

====== ========= ==============================================================
Bits   Field     Description
====== ========= ==============================================================
0      BUSY      A run is in progress
1      DONE      A run has ended since the last START (0 after reset)
2      FAIL      At least one entry has failed since the last START
7:3    reserved  Read 0
14:8   FIRST     Lowest failing entry, 0 when no entry has failed
15     reserved  Read 0
23:16  COUNT     Number of failing entries, 0 to JournalDepth
31:24  reserved  Read 0
====== ========= ==============================================================

A stuck check output of one entry shows in the result as follows.

======================================= ==========================================
Check output of entry i                 ST_TAG_STATUS after the run
======================================= ==========================================
Not stuck                               DONE 1, FAIL 0, FIRST 0, COUNT 0
Stuck at 0                              DONE 1, FAIL 1, FIRST i, COUNT 1
Stuck at 1                              DONE 1, FAIL 1, FIRST 0, COUNT JournalDepth
======================================= ==========================================

An output stuck at 1 fails every entry, because each entry then sees a tag error on its clean
tags. The signal that a testbench may force to model a stuck output is given in the interface
specification (Verification observation points).

Counters
--------

Every counter is 32 bits wide and saturates at 0xFFFF_FFFF. A write of any value clears it, and
an event flagged in the setup cycle of that write is not counted.

* CNT_COMMIT0/1 count valid aligned commit records of the context, re-executed ones included,
  squashed ones not. In lockstep context 1 does not count.
* CNT_VP_* count VPs of both contexts by trigger. When several triggers are pending at a VP,
  the VP counts under the first of FORCE, DRAIN, SYSTEM, DEVICE, WATERMARK, INTERVAL. Two VPs
  in one cycle with the same trigger add 2.
* A trap or SYSTEM commit whose VP cannot be taken in the cycle of the commit halts the cores. A
  VP can then be taken while they halt as well as the one taken once they have halted, so one
  such instruction can add 2 to CNT_VP_SYSTEM.
* CNT_RB_* count rollbacks of both contexts by the cause code of the error that started them.
  An error that starts the restore again is not counted, whether it is flagged during the beats
  or at the restart, where it aborts the cores again (see Recovery in the interface
  specification).
* CNT_CORRECTED counts cycles with at least one corrected error in validated data (journal or
  checkpoint).
* CNT_UNCORRECTABLE counts cycles with at least one uncorrectable error in validated data.
* CNT_SLVERR counts drain write responses with SLVERR or DECERR.
* CNT_FULL_STALL0/1 count cycles in which the core's port had a write presented and refused it
  only for lack of journal space.
* PEAK_OCCUPANCY holds the highest value OCCUPANCY has taken since reset or its last clear.
