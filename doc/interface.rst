Ondangwa-NTT interface
======================

The engine is one clock domain (``clk_i``) with one asynchronous active-low
reset (``rst_ni``). Software places jobs in descriptor rings in memory, rings a
doorbell through the AXI4-Lite registers, and reads completion records from a
completion ring. Every operand and result moves through the AXI4 manager.

Builds
------

Both builds share every port and register. They differ in the values below,
which software reads from the ``BUILD`` register.

================================  ============  ==============
parameter                         small         large
================================  ============  ==============
butterflies B                     1             4
ring dimension n                  256, 512      256, 512, 1024
modulus p                         odd, < 2^24   odd, < 2^31
Montgomery R                      2^24          2^31
AXI4 manager data width           64            128
polynomial slots                  6             8
================================  ============  ==============

Ports
-----

===========================  =====  ==========================================
port                         dir    description
===========================  =====  ==========================================
``clk_i``                    in     clock, 400 MHz target
``rst_ni``                   in     asynchronous reset, active low
``s_axil_*``                 --     AXI4-Lite subordinate, 12-bit address, 32-bit data
``m_axi_*``                  --     AXI4 manager, 64-bit address, ID width 4
``entropy_valid_i``          in     entropy word valid
``entropy_ready_o``          out    entropy word taken
``entropy_data_i[31:0]``     in     entropy word
``irq_o``                    out    level interrupt
===========================  =====  ==========================================

The AXI4 manager uses ID 0 for every transaction, INCR bursts of at most 16
beats that never cross a 4 KB boundary, full-width beats (``AxSIZE`` equal to
the data width), ``AxCACHE`` = 0011 and ``AxPROT`` = 000. It keeps at most four
reads and four writes outstanding. It never issues a narrow or a WRAP burst.

While ``rst_ni`` is low every valid and ready output is low and ``irq_o`` is
low. After reset every register holds its reset value, every slot and both
parameter sets are invalid, and no transaction is outstanding on either bus.

``rst_ni`` may be asserted asynchronously but must be released synchronously
to ``clk_i``, within the input delay of the constraints. An AXI4-Lite access
under way when ``rst_ni`` falls gets no response, so the host side must be
reset with the block.

Reset and the attached AXI4 port
--------------------------------

``rst_ni`` abandons every AXI4 transaction without finishing it. The engine
may therefore be reset alone only when it is idle on the manager port. Software
sets ``CTRL.STOP``, waits for ``STATUS.STOPPED`` (no job running and no AXI4
transaction outstanding), and then resets. A reset with transactions
outstanding must reset the interconnect or subordinate attached to the manager
port in the same cycle, or later responses of the abandoned transactions will
be taken as responses to new ones.

Registers
---------

All registers are 32 bits wide. Reads of unmapped offsets return 0 with OKAY;
writes to them are ignored. Partial writes (``WSTRB`` not all ones) update
only the enabled bytes. The register header ``sw/include/ond_regs.h`` gives
the same offsets and fields.

==========  ================  ======  ===========  ================================================
offset      name              access  reset        fields
==========  ================  ======  ===========  ================================================
0x000       ID                RO      0x4F4E5454   constant
0x004       BUILD             RO      build         [3:0] B, [7:4] max log2 n, [15:8] W, [19:16] slots, [27:20] AXI data width / 8
0x008       CTRL              RW      0            [0] STOP: take no new job; [1] CLEAR_FATAL, reads 0
0x00C       STATUS            RO      0x1          [0] IDLE, [1] STOPPED, [2] FATAL
0x010       IRQ_STATUS        W1C     0            [0] RECORD, [1] HALT, [2] FATAL
0x014       IRQ_ENABLE        RW      0            same bits as IRQ_STATUS
0x020       CPL_BASE_LO       RW      0            completion ring base, bits 31:4 (bits 3:0 read 0)
0x024       CPL_BASE_HI       RW      0            completion ring base, bits 63:32
0x028       CPL_SIZE          RW      0            [3:0] log2 of the entry count
0x02C       CPL_PROD          RO      0            [15:0] records written, free running
0x030       CPL_CONS          RW      0            [15:0] records read by software, free running
0x040       JOB_COUNT         RO      0            records written
0x044       FAULT_COUNT       RO      0            attempts ended by a detector
0x048       ECC_COUNT         RO      0            single ECC errors corrected
0x04C       IDLE_FAULT_COUNT  RO      0            detections charged to no job, saturating (see Progress and faults outside a job)
0x050-05C   FATAL_RECORD0-3   RO      0            the first record whose write failed, words 0 to 3 (see Rings)
0x060       WATCHDOG          RW      0x400        [15:0] LIMIT: cycles without progress before the progress detector fires
0x100+32r   RING_BASE_LO      RW      0            ring r base, bits 31:7 (bits 6:0 read 0)
0x104+32r   RING_BASE_HI      RW      0            ring r base, bits 63:32
0x108+32r   RING_SIZE         RW      0            [3:0] log2 of the entry count
0x10C+32r   RING_PROD         RW      0            [15:0] descriptors written by software, free running
0x110+32r   RING_CONS         RO      0            [15:0] descriptors finished by the engine, free running
0x114+32r   RING_CTRL         RW      0            [0] ENABLE, [1] HALT_ON_ERROR, [2] RETRY
0x118+32r   RING_MASK         RW      0x3FF        [7:0] slots, [9:8] parameter sets the ring's jobs may use
0x11C+32r   RING_STATUS       W1C     0            [0] HALTED: writing 1 clears the halt
==========  ================  ======  ===========  ================================================

``STATUS.IDLE`` is set when no job runs and no AXI4 transaction is
outstanding. ``STATUS.STOPPED`` is ``CTRL.STOP`` and ``STATUS.IDLE``
together. ``irq_o`` is the OR of the bits of ``IRQ_STATUS`` enabled in
``IRQ_ENABLE``. ``IRQ_STATUS.RECORD`` is set when a record is written,
``HALT`` when a ring halts and ``FATAL`` when a record write fails.

Rings
-----

Ring r holds 2^RING_SIZE descriptors of 128 bytes. Descriptor index i sits at
``RING_BASE + (i mod 2^RING_SIZE) * 128``. The ring holds work while
``RING_PROD != RING_CONS``; software must keep ``RING_PROD - RING_CONS`` at
most 2^RING_SIZE (modulo 2^16). The completion ring works the same way with
16-byte records at ``CPL_BASE + (i mod 2^CPL_SIZE) * 16``; the engine writes
a record only while ``CPL_PROD - CPL_CONS`` is below 2^CPL_SIZE, and waits
otherwise.

At each job boundary the engine serves the next enabled, non-halted ring with
work after the ring it served last (round robin over 0 to 3). It prefetches
that ring's next descriptor while the current job runs. A job is started only
with its completion entries reserved: one, or two on a ring with ``RETRY``
set.

Where requests meet, the outcome is as follows.

- Clearing ``RING_CTRL.ENABLE``, a halt of the ring, and a write to
  ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` discard a descriptor of
  that ring that has been fetched but not started. It is fetched again when the
  ring is next served. A job already started finishes.
- ``RING_CONS`` advances when the write response of a job's final record
  arrives, whatever its response code. A descriptor therefore runs at most once.
- A write to ``RING_PROD`` in the same cycle as the engine reads it takes
  effect for the next job boundary.
- ``CPL_CONS`` written in the same cycle as a record's reservation is seen in
  the next cycle; the engine only ever waits longer for it.
- ``CPL_PROD`` advances on every record's write response. ``JOB_COUNT`` and
  ``IRQ_STATUS.RECORD`` count only records written with OKAY.
- The decision to hand a job to the sequencer is taken one cycle before the
  hand-over. A STOP, disable or halt that arrives in that cycle does not
  withdraw the job.
- ``HALT_ON_ERROR`` halts the ring after every error record, also after a
  first attempt that is retried; the retry still runs.
- ``CTRL.STOP`` and FATAL hold back a retry that has not been handed over,
  and it is handed over once both are clear. A retry held this way is not a
  running job, so ``STATUS.IDLE`` and ``STATUS.STOPPED`` are set while it
  waits, once the first attempt's record has been written. A reset then
  drops the retry, and its descriptor has only the first attempt's record.
- A descriptor-fetch error record takes TAG from the fetched header and is
  written at the next job boundary, so ``RING_CONS`` never passes a job that
  has not run.
- A ring with ``RETRY`` set needs at least two completion entries, so with
  ``CPL_SIZE`` = 0 it never starts a job.
- After FATAL no new job starts until ``CTRL.CLEAR_FATAL``. The records of jobs
  already running are still written. ``FATAL_RECORD0-3`` hold the first
  record whose write failed since FATAL was last cleared, and a later failure
  does not replace it while FATAL is set. ``CLEAR_FATAL`` does not zero them.
  A ``CLEAR_FATAL`` in the same cycle as a failed record write is ignored.

Descriptor
----------

A descriptor is 128 bytes: a 16-byte header and seven 16-byte command slots,
command c at byte 16 + 16c. Words are little-endian. Reserved fields are
ignored. The engine reads all 128 bytes of a descriptor, whatever COUNT, and a
read error on any beat is a fetch error.

Header word 0: [15:0] TAG, [18:16] COUNT (commands, 1 to 7), [20] SET (the
parameter set of the job). Words 1 to 3 are reserved.

Command word 0:

========  =======  ==========================================================
bits      field    meaning
========  =======  ==========================================================
3:0       OPCODE   see below
6:4       DST      destination slot
10:8      SRC_A    first source slot
14:12     SRC_B    second source slot
21:16     WIDTH    bits per coefficient in memory, 12 to 32 (LOAD, STORE)
24        DOMAIN   0 COEF, 1 NTT (LOAD, STORE)
25        ORDER    0 natural, 1 bit-reversed (LOAD, STORE of NTT data)
28        SET      target parameter set (PARAM)
========  =======  ==========================================================

Word 1 is reserved. Words 2 and 3 hold the 64-bit byte address of the
operand in memory (LOAD, STORE, PARAM).

======  ======  ===============  ========================================================
code    name    slots            operation (n and p of the job's set)
======  ======  ===============  ========================================================
0x1     LOAD    DST              DST = n coefficients from memory
0x2     STORE   SRC_A            memory = n coefficients of SRC_A
0x3     NTT     SRC_A, DST       DST = forward NTT of SRC_A (COEF to NTT)
0x4     INTT    SRC_A, DST       DST = inverse NTT of SRC_A (NTT to COEF)
0x5     PMUL    SRC_A, SRC_B     DST = SRC_A * SRC_B pointwise (NTT)
0x6     PMAC    SRC_A, SRC_B     DST = DST + SRC_A * SRC_B pointwise (NTT)
0x7     ADD     SRC_A, SRC_B     DST = SRC_A + SRC_B (same domain)
0x8     SUB     SRC_A, SRC_B     DST = SRC_A - SRC_B (same domain)
0x9     PARAM   none             parameter set SET from the 16-byte block at the address
======  ======  ===============  ========================================================

Any source may equal the destination or the other source. Coefficients are
packed LSB first at WIDTH bits each from the command's byte address, which
may be any byte address. Because n is a multiple of 8, a buffer is exactly
n * WIDTH / 8 whole bytes, and a STORE writes those bytes and no other. COEF data is in natural order. NTT-domain
data in natural order holds a(psi^(2i+1)) at index i; in bit-reversed order
index i holds a(psi^(2 brv(i)+1)).

The PARAM block holds four 32-bit words: p, psi (a primitive 2n-th root of
unity mod p, in normal form), log2 n, and -p^-1 mod R. The PARAM block may
start at any byte address. The set is invalid from the start of the PARAM
command until every check passes: p odd, above 1 and below the build's limit,
log2 n within the build's range, psi below p, p = 1 mod 2n, psi^n = -1 and the
Montgomery constant right.
A PARAM invalidates every slot tagged with its set. A job that holds a PARAM
holds nothing else.

The STOREs of a job are staged on chip and written to memory only when the
job commits (see Stores and the commit). Staging holds 263 beats of the
manager port in both builds (256 beats, one polynomial of the build's largest
n at 32 bits, plus one partial end beat for each command). A STORE of n
coefficients at WIDTH bits from byte address A takes
``ceil(((A mod D) + n * WIDTH / 8) / D)`` beats, where D is the data width of
the manager port in bytes (8 small, 16 large). Because a LOAD reads memory as
it was when the job started, a LOAD whose byte range overlaps the byte range of
an earlier STORE of the same job would read stale data. Both rules are checked
when the job starts:

- a job whose STOREs together need more than 263 beats ends with DESCRIPTOR,
  and COMMAND names the first STORE that does not fit;
- a job in which a LOAD's byte range overlaps the byte range of an earlier
  STORE ends with DESCRIPTOR, and COMMAND names that LOAD. Ranges that only
  touch (one ends at the byte before the other starts) do not overlap.

The job checks run in this order, and the first failure is reported: COUNT,
a PARAM mixed with other commands, the job's SET against the ring's mask, the
job's set valid, then each command in order (its fields, its slots within the
build, its slots and a PARAM's SET against the ring's mask), then staging
capacity and overlap in command order. The job's SET is not checked in a job
that holds a PARAM. The two checks of the job's SET belong to no command, so
a PERMISSION or SET_INVALID that they raise reports COMMAND 0.

Each slot has a tag (valid, domain, set). A command that reads an invalid
slot or a slot of another set ends the job with a slot error; reading a slot
of the wrong domain ends it with a domain error. A command with both reports
the slot error. Writing a slot sets its tag.

Completion record
-----------------

=====  ======  ==================================================================
word   bits    field
=====  ======  ==================================================================
0      7:0     ERROR, 0 for success (codes below)
0      11:8    DETECTOR, the first detector that fired (codes below)
0      14:12   COMMAND, index of the command that failed
0      15      PARTIAL: the commit ended early after writing bytes, or met a write error
0      17:16   RING
0      18      ATTEMPT, 0 first, 1 retry
1      15:0    INDEX, the descriptor index in its ring
1      31:16   TAG, from the header
2      7:0     slots invalidated (destinations and slots with a double ECC error)
2      9:8     parameter sets invalidated (sets whose PARAM the job started, and sets with a double ECC error)
2      31:16   single ECC errors corrected during the job, up to its first error
3      31:0    clock cycles from the job's start to its end
=====  ======  ==================================================================

=====  ===============  ==========================================================
code   name             cause
=====  ===============  ==========================================================
0x00   OK
0x01   DESCRIPTOR       COUNT 0, bad opcode or field, PARAM with other commands,
                        COEF with bit-reversed order, STORE WIDTH below the bit
                        length of p, WIDTH outside 12 to 32, STOREs over the
                        staging capacity, a LOAD overlapping an earlier STORE
0x02   SLOT             source slot invalid or of another set, or a source or
                        destination slot outside the build
0x03   DOMAIN           source slot of the wrong domain
0x04   SET_INVALID      the job's parameter set is invalid
0x05   OPERAND          a loaded coefficient is not below p
0x06   PERMISSION       slot or set outside the ring's mask
0x07   SLVERR           SLVERR on a load or store
0x08   DECERR           DECERR on a load or store
0x09   FAULT            a detector fired (see DETECTOR)
0x0A   FETCH_SLVERR     SLVERR on the descriptor fetch; the ring halts
0x0B   FETCH_DECERR     DECERR on the descriptor fetch; the ring halts
0x0C   PARAM_CHECK      a PARAM block failed its checks
0x0D   FETCH_FAULT      the same descriptor failed its fetch checks twice
=====  ===============  ==========================================================

=====  ==========================================================
code   detector
=====  ==========================================================
0      none
1      double ECC error in the scratchpad
2      double ECC error in the twiddle store
3      residue mismatch
4      address or control copy mismatch
5      command word parity
6      DMA duplicate mismatch
7      evaluation check failed
8      progress watchdog
=====  ==========================================================

A job that ends in any error invalidates and zeroes every slot within the
build and the ring's mask that it names as a destination before the next job
starts, so a half-written slot is never read as valid. Every slot in which the
scratchpad found a double ECC error up to the job's first error is invalidated
as well, but it is zeroed only if it is also a destination. Word 2 of the
record lists both kinds, and a success record lists none. A ring with
``HALT_ON_ERROR`` halts after any error record. A job that ended with FAULT
before its commit started is run once more, with a new secret, if its ring has
``RETRY`` set and the fault did not damage a resident source or a parameter
set. Such a job has written no byte of memory. The retry runs after the
scrub, so a job that reads one of its destination slots before writing it
ends its retry with SLOT.
A job whose commit has started is never retried. Every attempt writes its own
record.

Stores and the commit
---------------------

A STORE runs at its place in the job. It reads its slot, converts each
coefficient out of Montgomery form, packs the coefficients at WIDTH bits and
writes the packed beats into staging. Nothing of any STORE appears on the
write channels until the job commits. The fault checker evaluates every
STORE's converted stream at the job's secret root and compares it with the
value the source slot must have.

The job commits when every command has finished, every compare has passed,
every check of the job's data has drained and no detector has fired. The
STOREs are then written from staging in command order, as INCR bursts of up
to 16 beats that never cross 4 KB. Partial first and last beats carry strobes
for the buffer's bytes only. The completion record is written after the last
write response of the commit has arrived.

- The commit first reads every staged beat back and checks it. A double
  error found there ends the job before any AW is issued, so memory is
  unchanged and the job may be retried. The commit counts as started when
  its first AW is issued.
- A detection or any other error before the commit has started leaves every
  byte of memory unchanged, and staging is discarded.
- Once the commit has started it is never abandoned. A detection during the
  commit stops it: no further AW is issued, a burst whose AW is valid or
  accepted still gets exactly AWLEN + 1 beats, and every beat not yet sent
  goes out with all strobes low. The record has ERROR FAULT, and PARTIAL is
  set if any beat with a strobe high was sent.
- A SLVERR or DECERR on a write response of the commit ends the job with
  that error, COMMAND naming the STORE of the failing burst, and PARTIAL
  set. No further AW is issued, and every beat that has not yet raised
  WVALID goes out with all strobes low. A beat whose WVALID is already high
  when the response arrives keeps its strobes, as the AXI4 protocol requires.
- The write checks cover the AW address and length registers, which drive
  ``m_axi_awaddr`` and ``m_axi_awlen`` directly, and the W register, which
  drives ``m_axi_wdata`` and holds each beat's staging check bits. Both are
  checked before their VALID rises and in every cycle that it is high. A W
  register that fails its check drives ``m_axi_wstrb`` low in the same
  cycle. Faults on the wires after these registers are not covered.
- A detection in the same cycle as the last write response of a clean commit
  is still charged to the job, which ends with FAULT and PARTIAL set.
- Single errors corrected in staging are not counted in the record's ECC
  field or in ``ECC_COUNT``.
- A completion record whose AW fails its copy compare before AWVALID rises
  is not sent. Its address and length are formed again from the ring
  manager's values and the record is sent once more. If the compare fails
  while AWVALID is held, the burst is finished with every strobe low and the
  record is sent once more in the same way. Only when the second attempt
  fails its compare too is the record treated as a record write that failed
  with SLVERR (``FATAL_RECORD0-3``, ``IRQ_STATUS.FATAL``).
- A record beat whose W register fails its check goes out with every strobe
  low, and the record is treated as a record write that failed with SLVERR.
- Every detection of the record path counts as described in Progress and
  faults outside a job. It never ends a job.
- When the DMA finds its two copies of an outstanding-transaction or beat
  count in disagreement, it reports the detection and issues no new AR or
  AW. An AWVALID, ARVALID or WVALID already high stays high with its payload
  unchanged until its handshake, however long the subordinate holds READY
  low. Every AW that has been accepted still gets exactly AWLEN + 1 W beats,
  with every strobe low from the detection on. Read beats and write
  responses are taken and dropped. Once no VALID is held, the DMA waits
  until the manager port has been quiet for 32 cycles and then starts its
  counts again. A VALID output is never withdrawn.

Progress and faults outside a job
---------------------------------

A job makes progress in a cycle with a lane issue, a scratchpad write, a
checker step or an AXI4 handshake. The engine counts the cycles of a running
job without progress, and the count pauses while the engine waits on the bus
(a VALID held without READY, or a read or write response owed) or on the
entropy port. When the count reaches ``WATCHDOG.LIMIT`` the progress detector
fires and the job ends with FAULT and detector 8. The count restarts at every
progress, and it does not run while the engine recovers from an earlier
detection. The lane issues of a PARAM command count as progress. A LIMIT
below 256 may fire in normal operation.

A detection is charged to the job whose data the faulty logic held. A
detection in the fetch of a descriptor for a job that has not started
discards that descriptor, which is fetched again. It fails no job and
increments ``IDLE_FAULT_COUNT``. A detector that fires while its logic holds
no job's data, for example between jobs, increments ``IDLE_FAULT_COUNT`` and
fails no job. The ring manager also keeps parity over each word of a fetched
descriptor while it waits, and a parity mismatch discards and refetches the
descriptor in the same way. ``IDLE_FAULT_COUNT`` saturates at 0xFFFFFFFF.

A descriptor is fetched at most twice. When its second fetch also fails
(a detection in the fetch or unpack, or a parity mismatch while it waits),
the ring gets a record with ERROR FETCH_FAULT, DETECTOR naming the detector
of the second failure, and the index and TAG as fetched. Like the other
fetch error records it is written at the next job boundary, and
``RING_CONS`` advances past the descriptor when its write response arrives.
A ring with ``HALT_ON_ERROR`` set then halts; a ring without it goes on with
its next descriptor. The other rings are served as usual throughout. Each
failed fetch still increments ``IDLE_FAULT_COUNT``.

The completion record path holds no data of any job. A detection there
(the AW address or length register of a record failing its copy compare, or
the W register of a record beat failing its check) increments
``IDLE_FAULT_COUNT`` once and fails no job, also when it fires while a later
job runs. That job finishes as it would have without the detection, and the
record follows the record rules of Stores and the commit.

The job hand-over from the ring manager to the sequencer is covered by
parity in every cycle, from the prefetch buffer to the register that the
sequencer reads. A mismatch found before the job has started discards the
job, which counts as a failed fetch of its descriptor (so it is fetched
again, at most twice in all). A mismatch in the fields that the ring
manager holds for the record while the job runs (ring, index, TAG and
attempt) ends the job with FAULT and detector 5, and its record still
goes to the right ring with the right index and TAG. A job is never run
from a flipped hand-over.

The ring manager keeps the descriptor of a started job until its final
record, with the parity of each 32-bit word from the fetch and a column word
that is the XOR of all 32 words. It also keeps the ring's slot and set masks
as they were at the first hand-over, under one parity bit, with a second
copy under its own parity. A retry runs from these words and masks. The
descriptor is not fetched again, and a write to ``RING_MASK`` between the
attempts does not reach the retry. Before the retry is handed over, every
word is checked against its parity, the column word is compared with the XOR
of the words, and the masks are checked against their parity. The outcome is
as follows.

- Every check passes: the retry runs as usual.
- Exactly one word fails its parity: the word is formed again from the
  column word and the other 31 words, and the retry runs from the repaired
  descriptor. If the column word agrees with the words, only the word's
  parity bit was wrong, and it is written again.
- The masks fail their parity and the second copy passes its own: the masks
  and their parity are written again from the copy. This is done beside a
  word repair as well.
- Any other failure (two or more words fail their parity, a repaired word
  still fails it, every word passes while the column word disagrees, or the
  masks and their copy both fail): the retry is handed over with the
  hand-over fault raised. It ends with FAULT and detector 5 before its
  commit, writes no byte of memory, and its record (ATTEMPT 1) is the final
  record of the descriptor.

These checks take at most four cycles after the first attempt's result and
are part of the recovery time. A repair by itself changes no counter, because
the flip it repairs has either already failed the first attempt or has not
reached the sequencer. A retry therefore never runs from a flipped word
that the parity or the column word shows, and a second hand-over flip fails
the retry as on the first attempt.

``WATCHDOG.LIMIT`` holds any value written, 0 included; the engine uses 1 in
place of 0.
