Ondangwa-NTT microarchitecture
==============================

The engine runs jobs of up to seven commands on polynomial slots held in an
on-chip scratchpad. One butterfly array does every arithmetic step, one
sequencer drives it, and a fault checker evaluates every polynomial at a
secret root of x^n + 1 so that no result leaves the block unless it matches.
The reference paper ("Towards Efficient Polynomial Multiplication for
Lattice-Based Cryptography", sections III and IV) supplies the negative
wrapped convolution with the psi scaling folded into the twiddles, bit
reversal in the address path, the 2.5n constant table and a memory scheme
that keeps the butterflies busy.

::

        AXI4-Lite                          entropy
            |                                 |
   +--------v--------+   jobs    +------------v-----------+
   |  ond_host       +---------->+  ond_seq  <---abort----+ ond_checker |
   |  regs, rings    |  results  |  ctrl, agen x2, pipe   |   shadows   |
   +---+---------+---+           +--+-----+-----+----+----+------^------+
       | fetch   | records          |     |     |    | lane 0     | taps,
   +---v---------v---+  load/store  |     |     |  +-v----------+ | detectors
   |     ond_dma     <--------------+     |     |  |ond_param_gen| |
   +--------+--------+                    |     |  +------------+  |
            | AXI4                   +----v-----v--------------------+
            v                        |       ond_bfly_array          |
                                     +----^-------------------^------+
                                   +------+------+    +-------+------+
                                   |ond_scratchpad|   | ond_twiddle  |
                                   +-------------+    +--------------+

Units
-----

=====================  ==================  =========================================
unit                   directory           contents
=====================  ==================  =========================================
register file, rings   rtl/regs            AXI4-Lite registers, four rings, prefetch, records, interrupt
DMA                    rtl/dma             AXI4 manager, packing, store staging and commit, checked copies
scratchpad             rtl/scratchpad      slot banks, bank map, bit reversal, SECDED, scrub
twiddle store          rtl/twiddle         two parameter sets, 2.5n table in B banks, constants
butterfly array        rtl/butterfly       B lanes, Montgomery multiplier, residue prediction
sequencer              rtl/sequencer       job control, address generators, issue pipeline, PARAM generation
fault checker          rtl/checker         secret root, evaluation lanes, shadows, detector collection
=====================  ==================  =========================================

Shared leaves (SECDED, residue mod 127, Montgomery multiplier, FIFO, RAM
wrappers) sit in rtl/common. One configuration package per build
(rtl/cfg/small, rtl/cfg/large) is selected by the build's file list; every
other file is shared.

Pipeline
--------

Every arithmetic command is a stream of issue words from the address
generator. The issue cycle is the cycle in which the registered issue word
drives the read ports. All other units act at fixed offsets from it.

=============================  ======  ===========================================
event                          cycle   constant in ond_pkg
=============================  ======  ===========================================
scratchpad and table read      0
operands at the lanes          4       ReadLatency
lane outputs registered        14      WriteDelay = ReadLatency + LaneLatency
write reaches the bank         15      IssueToCommit
=============================  ======  ===========================================

The Montgomery product takes eight stages (MulLatency) and the lane adds one
stage for the operand select and one for the add or subtract, so every mode
has the same latency of ten cycles. Within a transform the layers follow each
other with no gap: in natural butterfly order a position read at a layer
boundary was written at least n/(4B) cycles earlier, which is 16 for the
large build at n = 256 and never below IssueToCommit. Commands that read a
slot written by the previous command start at once only for the chained
pairs (NTT to PMUL or PMAC, PMUL or PMAC to INTT); any other dependent pair
waits IssueToCommit + 1 cycles after the last issue.

Arithmetic
----------

Values in slots and tables are in Montgomery form with R = 2^W. Loads
multiply by R^2 mod p and stores multiply by 1 in the lanes. Every operand on
an internal path is an ``operand_t``: value, residue mod 127 and a poison
bit. The lanes predict output residues from the operand residues and the
residue of the Montgomery quotient, using their own copy of the control, and
check every multiplier operand against its residue where it is consumed.

The forward transform is the merged Cooley-Tukey form with F[k] = psi^brv(k),
so slot position k holds a(psi^(2 brv(k) + 1)). The inverse runs
Gentleman-Sande layers with W[k] = omega^(-brv'(k)) (brv' over lg n - 1
bits, block k of a layer uses W[k]) and a final pass by P[i] = psi^(-i) n^-1.

Scratchpad and tables
---------------------

Position i of a slot lives in bank ``bank_of(i)`` and word i >> log2(banks).
For the large build bank[0] = i[0] xor the odd bits from 3 up, bank[1] =
i[1] and bank[2] = i[2] xor all bits from 3 up. For the small build the two
bank bits are the parities of the even and odd bits. The map keeps a layer's
2B positions, B consecutive positions and B consecutive positions after bit
reversal in distinct banks for every n and distance (unit test bankmap).

A parameter set's table is F at [0, n), W at [n, 1.5n) and P at [1.5n, 2.5n);
entry t lives in twiddle bank t mod B, so a cycle reads B consecutive
entries or broadcasts one.

Duplicated control
------------------

The sequencer runs two copies of the address generator from the same inputs.
The check copy travels down its own pipeline registers, held inverted so
that synthesis cannot merge it with the primary copy, and both copies reach
every point of use: the RAM ports of the scratchpad and twiddle store and the
lane inputs. A mismatch there raises the counter detector, blocks that
cycle's writes and poisons that cycle's read data. The DMA duplicates its
address, length, unpack and pack paths in the same way.

The command under preparation is registered as its index steps, from the
held entry after the current one, and carries its own parity, so the index
does not fan out through the command select into the tag checks.

A few fields of the check copy steer nothing downstream, so they are compared
in the sequencer itself and raise the same detector: the ready and busy flags,
and the two checker tap enables and the domain of the pass register. The
store credit count is kept twice as well. A difference between its copies is
reported once, after which the check copy takes the primary's value, and both
copies are reset at every job start and after recovery. A credit flip between
jobs is thus counted as a fault outside a job and does not fail the next one.

Parameter generation
--------------------

A PARAM command reads p, psi, log2 n and -p^-1 mod R. The generator checks
the block (range, p = 1 mod 2n, p * p_inv_neg = -1 mod R by shift and add),
computes R^2 mod p by 2W modular doublings and n^-1 by log2 n modular
halvings, and builds each table segment through lane 0 as 16 interleaved
running products. A segment first forms base^1 to base^16 one after another,
then each chain steps by base^16. Every chain runs one step past its
segment and must land on the negation of its own first value (psi^n = -1,
omega^(n/2) = -1, psi^-n = -1), so a wrong root or a fault in any step is
caught. The doubling subtracts p through a parallel-prefix borrow network
written out in gates, because synthesis makes a plain subtract there into a
ripple that misses the clock. The end value of a chain, p minus its first
value, is subtracted from registers over the two cycles after the first
value arrives (the lower half with its borrow first), and the operand
select of lane 0 comes from a registered decode of the next state that is
compared with the state in every cycle. A set at n = 1024 takes about 3,400
cycles. The set stays invalid
from the start of PARAM until every check has passed.

Lane 0 takes its control and immediates from the generator one cycle after
the generator's busy flag. The control, its check copy and the y operand are
written into the last lane registers of the issue pipeline in place of the
sequencer's own, and x is zeroed at its register outside the generator, so
no select sits between those registers and the lane. Only w keeps a select,
which feeds the multiplier operand registers.

Ring manager
------------

The ring manager serves the four rings round robin at job boundaries. It
fetches the next descriptor of the chosen ring into a prefetch buffer while
the current job runs and keeps even parity over each 32-bit word of it. The
ring select of the buffer is held three times (for the offer decision, the
entry address and everything else) and the index once, under one parity
bit. The copies and the word parity are compared in every cycle that the
descriptor waits, and combinationally in the cycle of the offer, so a flip
in that cycle still stops the copy into the hand-over register.

A fetch fails on a DMA detection during the fetch or a parity mismatch while
the descriptor waits. We discard the first failure and fetch the entry
again. Each ring keeps one bit that says its next entry has failed once, and
a second failure keeps the descriptor in the buffer with a FETCH_FAULT record
owed, which is written at the next job boundary like a bus error record.
The bit is cleared when the entry is offered or closed, on a base or size
write, and when the waiting descriptor is dropped by a disable, halt, STOP or
FATAL, because the entry is then fetched afresh. A mismatch of the ring or index copies
leaves the entry in doubt, so it is discarded, counted in
``IDLE_FAULT_COUNT`` and not charged to the bound.

The hand-over register takes the descriptor with the word parity of the
fetch, and the sequencer forms the parity of its held words from those
parity bits and the bits it leaves behind (reserved fields), never from the
held bits themselves. A flip of the hand-over register, in the cycle of the
accept included, is therefore found by the sequencer's own check of its held
words, which ends the job with FAULT and detector 5. The job starts at the
accept. An offer is made only while the sequencer is ready, and an idle
sequencer stays ready, so the register holds a job that has not started only
in the cycle of the accept.

The held words are checked from the load stage on, so a flip taken at the
accept is known in the cycle of the descriptor decision. A parity detection
there replaces the decision, because a flipped opcode or set mask bit would
otherwise end the job with DESCRIPTOR or PERMISSION. The reserved words
(header words 1 to 3 and word 1 of each command) are not held. Their parity
is checked once, on the hand-over register in the cycle of the accept, and a
mismatch is kept for the job like a held word that fails.

A retry reads the hand-over register again, so its words are checked and
repaired first (``ond_ring_scrub``). The register keeps a column word, the XOR
of the 32 descriptor words, taken from the prefetch buffer with the job.
Together with the word parity this is a row and column code: the parity names
a failing word and the column word rebuilds it. When the sequencer returns a
retryable FAULT, the scrub registers the failing words and the syndrome (the
column word XOR the words as held) in one cycle and writes the repair back in
the next, and the retry is offered in the cycle after that.

- One failing word and an odd syndrome: the word is XORed with the syndrome.
- One failing word and a zero syndrome: only the parity bit flipped, and it
  is written again.
- Masks that fail their parity while their inverted copy passes its own are
  written again from the copy, beside any word repair. The copy is taken
  with the job, so the retry keeps the masks of the first attempt.
- Anything else (two failing words, an even nonzero syndrome, no failing
  word with a nonzero syndrome, or masks and copy both failing) cannot be
  repaired. The retry is offered as it
  is and ``job_fault_o`` is held from the cycle after its accept until its
  result, so the sequencer ends it with FAULT and detector 5.

We chose the repair over a second fetch because the prefetch buffer holds the
next descriptor while the job runs, and a refetch would have had to drop it
and wait on memory inside the recovery time. A second copy of the 128-byte
descriptor would have cost 1,024 flops where the column word costs 32. The
fault is raised only after the accept because the sequencer's job is active
from then on, so the detection is charged to the retry and never counted as
idle. Two bits flipped in one word pass the word parity but not the column
word, so they fail the retry instead of running it. They are still not seen
on a first attempt, which the sequencer checks by word parity only.

The fields that the record needs while the job runs (ring, index, TAG and
attempt) are held twice, the second copy inverted, each with its own parity
bit. The record takes the copy whose parity holds, and a copy that fails is
written again from the other one. A failed copy raises ``job_fault_o`` for
one cycle, which the sequencer treats like its own parity error, so the job
ends with FAULT and detector 5 and its record still goes to the right ring.

Records are written one at a time, and the next one is issued when the
write response of the one before it has arrived. The DMA keeps one open
flag for its record, and a second record taken before the first response
lost a done pulse. That happened when a job's result and a FETCH_FAULT
record were pushed in consecutive cycles, and the consumer index and
``CPL_PROD`` then stayed a record behind until the next record was written.
A record write is short beside a job, and the four entries of the record
buffer absorb the wait. Only a result that meets a FETCH_FAULT or bus error
record, or a retried job, pushes two records close together.

The completion claim adds one or two entries at an offer and gives one back
when a job with a second entry reserved finishes without a retry. The three
sums are formed from the claim register ahead of the offer decision, which
only selects one of them.

DMA
---

The DMA is the block's only AXI4 manager. Loads and descriptor fetches use
the read channels, and the commit of a job's STOREs and the completion
records use the write channels. Bursts are INCR, up to 16 beats, and never
cross 4 KB. Two burst generators, the second held inverted, produce every
address and length. A generator takes the step into the next 4 KB page one
cycle after the burst that ends the page, from a registered carry, so the
page number increment never sits on the path of a burst address. The upper
half of the page number steps one cycle after the lower half, from a second
registered carry. A generator registers the count and width of its transfer at the start and
multiplies them in its setup cycle, so the multiply does not follow the
select of the request or of the staged list.

Loads are unpacked in two copies and each group is checked against p and
against the other copy before it enters the load stream. Each copy
registers its group size at the start. The new fill, the shifted beat and
the room for the next beat are each formed for both outcomes of the pop,
which only selects among them, because it is decided late and drives the
whole buffer. The AR registers
are compared with their copies at the handshake.

A STORE does not write memory. Its groups leave the store queue with their
residues checked, are packed in two copies compared beat by beat, and each
beat is written with its strobes and SECDED check bits into the staging RAM,
one beat a cycle. Each packed beat is registered before its encoder, and the
beat of the second copy is registered beside it. The two registers are
compared, and the encoded word is registered once more in front of the
macros, because the encoder and the macro pins do not fit in one cycle. That
RAM write lands a cycle after the write pointer moves, its address is checked
against the pointer, and the beat count of the STORE is taken at the RAM
write, so a lost or extra write is reported. Staging holds StagingBeats words behind
ond_ram_1r1w (fakeregfile_128x64 macros in both builds). The DMA keeps a
list of the job's staged STOREs (address, width, count, command) in two
copies. The two counts of the list are compared in every cycle, so a flip is
reported while the job runs and the job can be retried. A STORE is done once
its last beat is in staging. It reports XferMismatch after a residue error,
poison, a pack copy mismatch or a beat that would not fit in staging, and a
commit of such a job sends nothing.

The commit first reads every staged beat back, one beat a cycle, and decodes
it. A double error there ends the commit with XferMismatch before any AW, so
memory is unchanged and the sequencer may retry the job. The reads then
start again from the first beat, and the commit walks the list in staging
order:

- For each STORE the two burst generators start from the two copies of the
  list entry, so every burst address comes from two independent paths. The
  entry is selected a cycle ahead and registered in both copies.
- W beats are read from staging three words ahead of the W register. This
  hides the RAM's read latency, and a stream with WREADY high moves a beat
  every cycle.
- Up to four writes are outstanding, and one response slot is always kept
  for a completion record, which never waits for the commit's responses.
- The W channel follows the order of accepted AWs, so a record is written
  between two bursts of the commit and never inside one.
- WLAST is set by comparing the length queued with the accepted AW against
  a bitwise vote of three beat counts. A flip of one count is a detection
  and still gives every burst exactly AWLEN + 1 beats.

``commit_started_o`` is high from the first AWVALID of a STORE burst to the
end of the commit. The sequencer allows a retry only of a job whose commit
never raised it.

We check the last registers before the port:

- The AW address and length registers drive ``m_axi_awaddr`` and
  ``m_axi_awlen`` directly. They are loaded one cycle before AWVALID may
  rise and compared with their inverted copies in that cycle and in every
  cycle that AWVALID is high.
- The write side keeps the address of a completion record in two copies,
  the second inverted, from the request until its response. A record AW
  that fails its compare is loaded once more from these copies. If it
  failed before AWVALID it was dropped, and if it failed while AWVALID was
  high its burst went out with all strobes low and the second attempt
  follows that burst's response. No other record is taken until then. A
  failure of the second attempt reports the record with SLVERR.
- A record holds no data of the running job, so a failing record AW or W
  register raises ``record_fault`` instead of ``err_dup``. It goes straight
  to ``IDLE_FAULT_COUNT`` and never reaches the checker, and a job that runs
  beside the record is not touched.
- The W register holds data, strobes and WLAST with the check bits of one
  SECDED code over all three. A beat's staging check bits are checked as it
  leaves staging, where a single error is corrected, and the beat is encoded
  again with its WLAST. The W register is checked in every cycle that WVALID
  is high, and a register that fails has its strobes cut at the port in the
  same cycle.

Faults on the wires after these registers are not covered.

=====================================  ==========================  ==================================
check                                  when                        on a failure
=====================================  ==========================  ==================================
residue of a store group               group leaves the queue      STORE XferMismatch, err_dup
pack copies                            every staged beat           STORE XferMismatch, err_dup
AW register copies                     before and during AWVALID   AW dropped if not yet valid,
                                                                   a record is sent once more
                                                                   and raises record_fault
W register check bits                  every cycle of WVALID       strobes cut, record_fault and
                                                                   SLVERR for a record beat
staging write register copies          every staged beat           STORE XferMismatch, err_dup
staged list counts                     every cycle                 err_dup, commit refused
staging double error, read-back        before the first AW         commit detection, no AW
staging double error, bursts           beat leaves staging         beat sent without strobes
list, generator and state copies       every cycle of the commit   commit detection
staging pointers                       every cycle of the commit   commit detection
AR register copies                     AR handshake                load XferMismatch, or descriptor
                                                                   fault during a fetch
descriptor flag copies                 every cycle                 descriptor fault
queue pointers and counts, bus flags   every cycle                 count restart
=====================================  ==========================  ==================================

Every failure during the commit is a commit detection. It raises
``err_dup`` once, and the commit then reports XferMismatch unless a write
error or an abort came first. A detection during a descriptor fetch goes to
the ring manager as ``desc_fault`` with the last beat instead, and the
descriptor is fetched again.

After a detection, an abort or a write error in the commit, no further AW is
issued and an AW that is loaded but not yet valid is dropped. Every beat
still owed to an accepted AW goes out with all strobes low, so each burst
gets exactly AWLEN + 1 beats. The commit reports the first of these events,
and PARTIAL if a beat with strobes had been sent or a write error came back.
An abort before the commit discards staging, so memory stays as it was.

Every queue of the DMA is an ``ond_dma_queue`` built on ``ond_fifo``. Each
entry is stored with the value of an inverted copy of the write pointer,
which carries a lap bit, and the tag of the head must equal an inverted copy
of the read pointer. A stray FIFO pointer therefore shows as a wrong tag as
soon as the entry reaches the head, and the count is compared with its copy
in every cycle. From a depth of three the head is held in a register in
front of the FIFO, which keeps the FIFO read select off the paths that
start at the head without changing occupancy or latency. That FIFO is
rounded up to a power of two and never holds more than the depth less one. The AW,
W, record and descriptor flags have inverted copies. When the descriptor flag and its copy disagree, ``desc_fault`` is
raised and both are set again from whether a descriptor burst is still owed.
The ring manager discards the descriptor in flight, or counts the fault as
idle, and the running job is not touched. When another pair disagrees the
DMA raises ``err_dup``, takes and drops every R beat and B response, sends
owed W beats without strobes and issues nothing new. An AWVALID, ARVALID or
WVALID that is already high stays high with its payload until its
handshake. The quiet count runs only while no VALID is held, and after 32
cycles without a beat, a response or a handshake the queues, counts and
flags restart from zero. A descriptor fetch that both copies of its flag
hold open is completed with zero beats and ``desc_fault``, and a record that
both copies hold open is reported with SLVERR. A subordinate that never
takes a held VALID keeps the DMA in this state, which the watchdog then
reports. No single flip of a DMA register can leave the DMA waiting on a
subordinate that answers, and the unit test checks this for 29 registers.

The staging read pointers and the prefetch queue are held at their start
while the commit is idle, and they take an outside staging clear one cycle
late, so neither ``commit_i`` nor the abort path from the sequencer reaches
them. Reads run only inside a commit, which an outside clear never meets.

``progress_o`` is high in a cycle with any AXI handshake, a staging write or
a beat of the read-back check.
``bus_wait_o`` is high while an AXI VALID output waits for its READY or
while read data or a write response is owed.

Fault checker
-------------

The sequencer sends the checker one command list per data command before its
first issue, and marks the issue words whose lane inputs (read port) or lane
outputs (write port) the checker must see. Stream commands bind to the taps
of their port and halves in order and end on a tap marked last. ChkEval
evaluates a COEF stream at r, ChkCapture takes NTT position brv(t), the
compare forms check a result against the shadow, and ChkCopy, ChkMul,
ChkMac, ChkAdd and ChkSub carry the shadows through the commands. The
sequencer waits for the checker to be idle before the commit and before a
success result. The first detector of a job raises abort with its code.

Every STORE is compared before it can be committed. Ahead of the STORE pass
the sequencer sends ChkStoreEval for a COEF source or ChkStoreCapture for an
NTT source, bound to half 0 of the write port, where the coefficients have
already left Montgomery form. The same Horner lanes then give the value at r
in normal form, and the capture at brv(t) is a normal-form coefficient as
well, while the shadow holds the value in Montgomery form. We take the shadow
through a Montgomery product by 1 and compare the two exactly. The product is
started as soon as the store command is the oldest one in the checker, so in
a normal pass it is ready long before the stream result and costs no cycles.
For an NTT source the write-port taps carry the slot position of each output
in pos0, so the capture works for either ORDER of the STORE.

A detection is charged to the job whose data it touched:

- The sequencer holds job_active_i high from the job accept to its result. A
  detector that fires while it is low, or in the cycle of the clear that
  comes with the result, pulses idle_fault_o (counted in IDLE_FAULT_COUNT)
  and leaves abort_o low, so no later job fails for it. A detector held high
  for several cycles counts once.
- A bad table word read for the powers of r is the exception. The checker is
  prepared ahead, so this read can come before the job is accepted. The fault
  is held until the clear and aborts the job that would run on those powers.
- idle_o stays low while a detection is still on its way to abort_o (a
  compare that has just retired, or tap poison in its two-cycle pipeline).
  A job is therefore never seen finished and clean one cycle before its abort
  rises, and the clear at the result leaves nothing pending. For a stream
  that starts before the powers of r are ready, idle_o takes a wider bound
  from registers, a tap meeting any queued stream while the powers are not
  ready.

entropy_wait_o is high while the oldest command is ChkStart, no entropy word
is held and the port offers none. The progress watchdog pauses on it.

Every multiplier of the checker (Horner lanes, combine and shadow unit) takes
its operands from four registers, one per 16x16 partial product, so that no
register drives the whole first stage. The copies carry no residue. A flip in
any of them either leaves the product unchanged or changes it by a nonzero
amount mod p, which can only make a later compare fail.

Each Horner lane reads its pop and step flags from its own copy of the lane
group's head control. The copies are not compared, because a flip in one
only puts that lane's chains out of step, which a later compare or the
progress watchdog finds.

A few rules keep the checker's lanes and streams in step with the passes:

- The checker is prepared ahead. When a job ends, the sequencer sends
  ChkStart for that job's set, so the next job on the same set starts with
  its secret and its powers of r already in place. A job on another set, a
  PARAM job or a reset drops the preparation. Every job still gets a secret
  of its own, drawn after the previous job ended.
- A command's stream commands wait until the running pass has sent its first
  taps, and until enough of the two lane groups are free.
- A COEF-domain ADD or SUB whose two sources both lack a shadow first
  evaluates source a in a read-only pass, because the checker has lanes for
  two streams at once.
- A PMAC whose destination lacks a shadow first captures it in a read-only
  pass.

Staged stores and the commit
----------------------------

A STORE runs at its place in the job, but only into the DMA's staging RAM.
The sequencer clears staging when it accepts a job, and the DMA appends each
STORE after the ones already staged. Ahead of each STORE pass the sequencer
sends ChkStoreEval or ChkStoreCapture, and the write-port taps of the pass
carry the slot position of every lane output 0. A source without a shadow is
evaluated from the pass's own reads in the same list.

The job commits when every command has finished, the checker is idle after
ChkEnd and the last writes have drained. The sequencer then pulses the
commit and waits in its own state for the DMA to report the commit done,
and only then gives the result. A job that staged nothing goes straight to
its result, so jobs on resident slots spend no cycles on the commit.

Two checks of the job's descriptor run after the field, mask and set checks,
one command a cycle, and only in a job with a LOAD or STORE. Each range
compare is split into a high and a low part and registered before the
failure is decided, so the scan ends three cycles after its last command.

- The STOREs of the job together must fit in StagingBeats beats, counted
  with ``store_beats()`` from each buffer's offset in the beat. The first
  STORE that does not fit fails the job with ERROR DESCRIPTOR.
- A LOAD whose byte range overlaps that of an earlier STORE of the same job
  fails with ERROR DESCRIPTOR, because the LOAD would read memory as it was
  before the job.

Progress watchdog
-----------------

The sequencer counts the cycles of a running job without progress, from the
cycle after the accept to the result, and not in recovery. Progress is a
lane issue (the parameter generator's too), a scratchpad write, a checker
command, tap or table read, or a DMA handshake or staging write. The count
pauses while the DMA waits on the bus and while the checker waits for an
entropy word. When it reaches WATCHDOG.LIMIT the job ends with FAULT and
detector 8 and goes through the usual recovery.

Recovery
--------

On an abort or any other job error the sequencer stops issuing, blocks every
scratchpad write, tells the DMA to drain what it owes, and scrubs every
destination slot of the job in all banks at once. The result goes to the
ring manager, which writes the record as soon as the write channel is free
and starts the next job (or the retry) without waiting for the record's
response. A job that ends in an error of any kind leaves none of its
destination slots valid, because a slot that was half written would
otherwise carry a valid tag.

Before the commit an error leaves memory untouched. The DMA discards
staging on the abort, and a FAULT may be retried under the usual conditions.
Once the commit has started the job is never retried. A detection during the
commit goes through recovery as before, and the abort makes the DMA finish
every burst it owes with zero strobes. The record then takes PARTIAL from
the DMA's commit report. A write error of the commit ends the job with that
error, COMMAND naming the STORE of the failing burst and PARTIAL set.
Recovery gives the result only after the DMA has reported the commit over.

The result leaves the sequencer from registers, one cycle after the
decision.

The scratchpad and the twiddle store stop their ECC reports (the slots or
sets with a double error and the count of corrected words) from the cycle
after a job's first error until the next job is accepted. They take the
recovery's write block for this. A read whose request was hit by a fault can
return a word of a slot or row that the request never named, and its report
would otherwise name a slot that is not damaged. The sequencer counts every
report it receives during a job, so the record's count and ``ECC_COUNT``
cover the job up to its first error. The double-error detectors are not
gated, and a real double error in such a slot is found the next time the
slot is read.

The residue of a loaded coefficient is computed from the DMA's checked word
and registered beside the value, ahead of the load register, so that a flip
of that register shows as a residue mismatch in the lane.
