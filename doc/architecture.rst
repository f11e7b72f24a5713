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
DMA                    rtl/dma             AXI4 manager, packing, duplicated address and pack paths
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
caught. A set at n = 1024 takes about 3,400 cycles. The set stays invalid
from the start of PARAM until every check has passed.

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
  rises, and the clear at the result leaves nothing pending.

entropy_wait_o is high while the oldest command is ChkStart, no entropy word
is held and the port offers none. The progress watchdog pauses on it.

Every multiplier of the checker (Horner lanes, combine and shadow unit) takes
its operands from four registers, one per 16x16 partial product, so that no
register drives the whole first stage. The copies carry no residue. A flip in
any of them either leaves the product unchanged or changes it by a nonzero
amount mod p, which can only make a later compare fail.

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

Coefficients on their way to a STORE carry their residue into the DMA's
store queue, where it is checked as each group leaves the queue. A mismatch
poisons the beat, and that beat and every later beat of the store go out
with zero strobes. A job whose STORE has started is not retried, because
its destination may be partly written and may be an operand of the retry.
The destination is therefore not always left untouched: the record's
PARTIAL bit says whether any of it was written.
