# Ondangwa-NTT

A fault-checked lattice polynomial engine for post-quantum key exchange and
signatures, written in SystemVerilog for the public-key block of a
root-of-trust chip. It runs negacyclic multiplies, multiply-accumulates and
number theoretic transforms over run-time primes, and it evaluates every
polynomial at a secret root of x^n + 1 so that a result touched by a fault is
reported instead of released. The repository also holds the engine's two
companion blocks, each usable alone: a first-order masked sampler (see
[Masked sampler](#masked-sampler)) and a fault-checked elliptic-curve engine
(see [Elliptic-curve engine](#elliptic-curve-engine)).

This is release 1.3 of the repository. It holds release 1.0 of the lattice
engine and of the masked sampler, and release 1.1 of the elliptic-curve
engine, whose ID register reads 0x45430101.

```
        AXI4-Lite                         entropy
            |                                |
   +--------v--------+   jobs   +------------v-----------+
   | registers, rings+--------->+ sequencer  <--abort----+ fault checker |
   +---+---------+---+ results  +--+-----+-----+----+----+------^-------+
       | fetch   | records         |     |     |    |           | taps,
   +---v---------v---+ load/store  |     |     |    |           | detectors
   |       DMA       <-------------+     |     |    |           |
   +--------+--------+              +----v-----v----v-----------+---+
            | AXI4 manager          |     butterfly array (B lanes) |
            v                       +----^-------------------^------+
                                  +------+------+    +-------+------+
                                  | scratchpad  |    | twiddle store|
                                  +-------------+    +--------------+
```

## Builds

| parameter | small | large |
|---|---|---|
| butterflies | 1 | 4 |
| ring dimension n | 256, 512 | 256, 512, 1024 |
| modulus | odd prime below 2^24 | odd prime below 2^31 |
| AXI4 manager data | 64 bits | 128 bits |
| polynomial slots | 6 | 8 |

Both builds come from one source; `rtl/ond_small.f` and `rtl/ond_large.f`
select the configuration package.

## Features

- Commands LOAD, STORE, NTT, INTT, PMUL, PMAC, ADD, SUB and PARAM on slots,
  up to seven per job, from four descriptor rings in memory, with a completion
  ring, one interrupt, per-ring halt on error, retry on fault and slot masks.
- Parameter sets generated and checked on chip from p, psi, log2 n and the
  Montgomery constant.
- SECDED on every scratchpad, table and staging word, residue codes mod 127 on
  every lane operation and multiplier operand, duplicated address generation
  compared at every point of use, duplicated DMA address, packing and bus
  counts, and evaluation at a secret root r = psi^(2t+1) of every operand,
  result and stored stream.
- STOREs staged on chip and written to memory only when the whole job has
  passed every check, so a detection before the commit leaves memory
  untouched and the job can be retried.
- Parity over the job hand-over from the prefetch buffer to the sequencer in
  every cycle, and checked copies of the fields a completion record needs. A
  retry runs from held descriptor words that a column word repairs, so one
  flipped word does not cost the retry.
- A descriptor whose fetch fails twice gets a FETCH_FAULT record instead of
  being fetched again without end, and a completion record whose address
  fails its check is formed again and sent once more, counted apart from any
  running job.
- No AXI4 VALID is withdrawn after a detected fault: a held request waits for
  its handshake and an accepted write burst gets all its beats, with strobes
  low.
- A progress watchdog, so that no single flip hangs the engine, and faults
  outside a job counted without failing the next one.

## Masked sampler

The masked sampler (`ond_smp_top`, file list `rtl/ond_sampler.f`, specification
`doc/sampler.rst`) turns a hash stream, such as SHAKE256 over a seed and a
nonce, into the secret and noise polynomials of a lattice scheme by the
centered binomial distribution. The stream arrives as two Boolean shares and
every coefficient leaves as two arithmetic shares mod q, so no unmasked input
bit or output coefficient is ever held. It shares the engine's clock, reset
style and common leaf modules and instantiates none of the engine's units.

```
  hash stream, two Boolean shares                      entropy
        |                                                 |
  +-----v------+   a, b bits   +-----------+   y    +-----v------+
  |  unpacker  +-------------->+  masked   +------->+  converter |
  | (gearbox   |   per share   |  adder    |  three | Boolean to |
  |  per share)|               | (DOM AND) |  bits  | arithmetic |
  +------------+               +-----^-----+        +--^------+--+
                                     | fresh bits      | r mod q |
                               +-----+-----------------+--+      |
                               | uniform source, FIFOs    |      v
                               +-----^--------------------+  output buffer
                                     | 256 bits a cycle          |
                               +-----+--------------------+      v
  AXI4-Lite -> registers       | mask generator (Trivium) |  c0, c1 mod q
                               +--------------------------+
```

- n of 256, 512 and 1,024, eta 2 and 3, any odd q from 17 to 2^31 - 1,
  one coefficient a cycle and polynomials back to back.
- First-order DOM AND gadgets with registered cross-domain terms, a refresh
  before the gadget whose inputs share input bits, and a Boolean to arithmetic
  conversion mod q with z registered before it meets share 0.
- Four Trivium instances reseeded from the entropy port for every polynomial,
  values uniform mod q by rejection below m*q, eight fresh bits a
  coefficient, and FIFOs flushed on every ENABLE and zeroed when idle.
- Short and long packets, ABORT and ENABLE with two polynomials in flight,
  every stage's share registers zeroed as soon as they hold no coefficient.

## Elliptic-curve engine

The elliptic-curve engine (`ond_ec_top`, file list `rtl/ond_ec.f`,
specification `doc/ec.rst`) computes the classical half of a hybrid key
exchange: the public key k·G of an ephemeral key pair (KEYGEN) and the shared
secret k·P (ECDH), on P-256, P-384 and X25519. It never releases a result that
a fault has touched. It shares the engine's clock, reset style and common leaf
modules and instantiates none of the engine's or the sampler's units.

```
  AXI4-Lite                                                       entropy
      |                                                              |
 +----v-------+ host  +-------------------------------+      +------v-----+
 | registers, +------>+ register file: 42 elements,   +<-----+  entropy   |
 | windows    |       | two 1R1W RAM copies, SECDED   |      | (lambda by |
 +----+-------+       | over data and row address,    |      | rejection) |
      | start, abort  | residues mod 2^17 - 1         |      +------^-----+
 +----v-------+       +--+------------^---------^-----+             |
 | fault      |  reads   |   writes   |         |                   |
 | checker    |  +-------v------+  +--+-------+ |                   |
 | (classes,  |  | multiplier   |  | adder    | |                   |
 | watchdog,  |  | 13 PEs, four |  | 128-bit  | |                   |
 | retry,     |  | slots        |  | rows     | |                   |
 | release)   |  +-------^------+  +--^-------+ |                   |
 +----^-------+          |  issue    |         | constants          |
      |            +-----+-----------+---------+-----------+        |
      +------------+ sequencer: two compared copies, program and   +--------+
        end, detections | constant tables, scoreboard, swap bit    |
                   +-----------------------------------------------+
```

- P-256 and P-384 KEYGEN and ECDH with the NIST scalar range check and full
  point validation; X25519 KEYGEN and ECDH with clamping, bit 255 of u
  ignored, a non-canonical u reduced and ZERO_RESULT for an all-zero output.
- Montgomery arithmetic on a word-systolic multiplier of 13 processing
  elements with four products in flight, and a row adder for add, subtract,
  reduce, conditional swap, compare and zero test.
- Projective coordinates randomized with two randomizers from the entropy
  port, a fixed-length Montgomery ladder with the complete formulas for a = -3
  and the RFC 7748 step, the swap done on data, and inversion by a fixed
  addition chain per curve, so the cycle count never depends on the scalar or
  the point.
- Residue checks mod 2^17 - 1 on every product, quotient digit and adder
  result, SECDED over the data and row address of every stored row with the
  check bits formed at the producer, two sequencer copies compared every
  cycle, a used-scalar record compared with the scalar, and the checks of the
  ladder's coherence, Z·Z^-1 = 1, the output, the input conversion and the
  result read-back before RELEASE.
- A watchdog that counts only cycles in which progress is possible, one retry
  with fresh randomizers, ABORT, CLEAR, and every element cleared after every
  operation.

## Running

```
make ci          # lint, elab, test, formal, coverage, leakage (short) and mutants:
                 # what continuous integration runs, for all three blocks
make lint        # Verilator -Wall and slang on both builds and the two companion blocks
make elab        # the design read whole by the synthesis tool's checker, both builds and both companions
make test        # unit and top-level tests of all three blocks, also from a
                 # random start state, and the targets
make formal      # bounded proof of the ring manager and its cover points
make coverage    # line, branch and cover-point coverage of the engine's tests
make mutants     # planted faults against the tests that should catch them, and
                 # equivalence proofs of the rows that no test can catch
make synth       # synthesis of both builds at 400 MHz, slow corner, failing on
                 # negative slack (release check)
make pnr-all     # layout of every unit of both builds (release check)
make equiv       # each synthesized build proved equal to its RTL (release check)
make equiv-pnr   # each routed unit proved equal to its RTL (release check)
make gls flips   # a multiply on each synthesized netlist from unknown values,
                 # and one flip of each kind of check copy in it (release checks)

make sampler-test      # the sampler's unit and top-level tests (part of make test)
make sampler-formal    # bounded proof of the sampler's output stream
make sampler-formal-unbounded # its count and order properties unbounded (outside CI)
make sampler-coverage  # line, branch and cover-point coverage of the sampler
make sampler-leak      # short fixed-versus-random leakage test and the
                       # adder's exact probe check (CI)
make sampler-leak-exact # the exact probe check of the masked adder alone
make sampler-leak-full # full leakage test (outside CI)
make sampler-signoff   # the sampler's synthesis, layout, equivalence and
                       # netlist tests (release checks)

make ec-test           # the elliptic-curve engine's tests, program and vector
                       # checks (part of make test)
make ec-formal-ci      # its sequencing proofs that CI runs
make ec-formal         # the same and the bounded-liveness proof (outside CI)
make ec-synth-met      # its synthesis at 400 MHz, failing on negative slack
make ec-campaign       # its full fault campaign, 2,000 operations (outside CI)
make ec-coverage       # its line, branch and cover-point coverage (outside CI)
```

`.ci/run` installs what the checks use and runs `make ci`. The tools behind
these targets, their versions and which one runs each step are listed in
`tools/README.rst`. The layout targets need an OpenROAD-flow-scripts
installation in `FLOW_HOME`.

## Measured results

### Engine

Cycle figures come from the top-level testbench with the memory model at a
read latency of 10 cycles and no backpressure, measured from the doorbell
write to the last beat of the job's completion record.

| target | bound | small | large | make target (test) |
|---|---|---|---|---|
| full multiply, operands resident, n = 256 | 3,684 (small), 996 (large) | 3,678 | 984 | `make test` (target_multiply) |
| full multiply, operands resident, n = 512 | 8,036 | 8,030 | | `make test` (target_multiply) |
| butterflies busy in a forward NTT, n = 1,024, doorbell to record | 95% | | 95.24% (98.08% from the first lane issue) | `make test` (target_busy) |
| flips reported, 2,000 jobs (detected / (detected + missed + hangs)) | 99% | 100% (1,024 detected, 0 missed, 976 no effect, 0 hangs) | 100% (896 detected, 0 missed, 1,104 no effect, 0 hangs) | `make test` (fault_campaign) |
| detection to next job start | 200 cycles | 131 | 131 | `make test` (fault_recovery) |

A detected flip counts in the campaign figure whether or not it would have
changed the result, because the engine stops the job first. The campaign runs
with the bus protocol checker on, except for the 53 jobs a build whose flip
hits a register that drives a manager port output directly, and no job broke
the protocol.

Both builds reproduce the Python vectors (galois NTT and a schoolbook
negacyclic product) for n of 256 and 512, and of 1,024 in the large build,
on three primes each, one just under the build's modulus limit
(`make test`, param_and_multiply). Every top-level test also passes from a
random register and RAM state before reset (`make test`).

| check | result | make target |
|---|---|---|
| line and branch coverage, both builds merged | 98.6% of lines, 98.2% of branches, 25 of 25 cover-point bins | `make coverage` |
| ring manager proof | bounded to depth 24, passes; 9 of 9 cover points | `make formal` |
| planted faults (engine rows) | 30 rows: 28 caught by their tests, 2 (M13, M18) proved equivalent, none waived | `make mutants` |
| synthesis at 400 MHz, slow corner | no failing endpoint in two runs in a row; worst +205.6 ps (small) and +111.5 ps (large) | `make synth` |
| layout of every unit, both builds, each path between units split between the two layouts, no hold credit at the ports | every net routed and no DRC in 16 of 16; setup and hold met at both corners in 14; the large DMA and large scratchpad miss setup at WC by 34.1 ps and 93.8 ps (see known issues) | `make pnr-all` |
| each routed unit equal to its RTL | 16 of 16 proved with every unknown of the reference matched, each in under a minute | `make equiv-pnr` |
| each synthesized build equal to its RTL | proved for both, every unknown of the reference matched | `make equiv` |
| multiply on each synthesized netlist from unknown values, and one flip of each kind of check copy in it | pass in both builds, control outputs known at the reset release | `make gls flips` |

Every figure above is of the engine's release 1.0 RTL. Lint, elab, test,
coverage, the ring proof and the mutants (one `.ci/run`), two runs of `make
synth`, the unit layouts of `make pnr-all`, `make equiv-pnr`, `make equiv` and
`make gls flips` were run on the current source, whose engine RTL differs from
release 1.0 only in the text of the SECDED leaf modules; synthesis gave the
same figures as on release 1.0. The large build's butterfly array and checker are
laid out at reduced size (one lane, one lane group), and its DMA and
scratchpad, which are over 40,000 cells, are laid out whole.
The per-unit figures are in `doc/synthesis.rst`, and the verification
figures in `doc/verification.rst`.

### Masked sampler

| target or check | bound | result | make target |
|---|---|---|---|
| S1: cycles from one first input beat to the next, back to back, n of 256, 512 and 1,024, eta 2 and 3, q of 17, 3,329 and 2^31 - 1 | n + 32 | n in every case | `make sampler-test` (target_s1) |
| S2: largest abs(t), fixed versus random, register bits and Hamming distances (a) and glitch-extended probes (b), short run, 6,000 traces at eta 3, q = 3,329 and 3,000 at eta 2, q = 17 | 4.5 | no point over 4.5 in both halves (largest 3.10 in both halves; 5.90 in one set) | `make sampler-leak` |
| S2, masked adder alone: every glitch-extended probe over every sharing and fresh bit of a coefficient, eta 2 and 3 | no probe depends on the secret | none does (98 probe groups at eta 3, 95 at eta 2) | `make sampler-leak-exact` |
| S2: the same, full run, three configurations of 20,000 traces | 4.5 | no point over 4.5 in both halves (largest 3.57 in both halves; 5.36 in one set) | `make sampler-leak-full` |
| S3: synthesis at 400 MHz, slow corner | no failing endpoint | worst +191.2 ps | `make sampler-synth-met` |
| S3: layout of the whole block | routed, no DRC, no negative slack | 42,132 nets routed, 0 DRC; setup +424.7 ps (WC), hold +4.9 ps (BC), with no hold credit at the ports | `make sampler-pnr` |
| S3: synthesized and routed netlists equal to the RTL | proved | both proved, every unknown matched | `make sampler-equiv` |
| S3: a top-level test on the synthesized and routed netlists from unknown values | pass | vectors passes on both, control outputs known | `make sampler-gls sampler-gls-pnr` |
| each output share alone uniform mod q, chi-square at 0.001 | 39.25 (q = 17), 144.57 (q = 97) | 16.16 and 17.17 (q = 17), 76.18 and 82.25 (q = 97) | `make sampler-test` (share_stats) |
| line and branch coverage of the sampler | 90% | 99.3% of lines, 98.6% of branches, 19 of 19 cover-point bins | `make sampler-coverage` |
| output stream proof at n = 4, randomness valids free | bounded | passes to depth 34 (the five count and order properties) and 28 (all nine); beat n of the first polynomial at step 27, ABORT with two polynomials open at step 17 | `make sampler-formal` |
| the five count and order properties of that proof, traces of any length | proved | proved, 1,219 s of CPU | `make sampler-formal-unbounded` |
| planted faults: ten one-line faults and six deliberate masking bugs | | ten one-line faults: 9 caught, 1 (M48) proved equivalent; masking bugs: 5 caught by `make sampler-leak` (M36 by its q = 17 configuration), and M39, which opens no first-order leak, caught by the masked adder's unit bench; none waived | `make mutants` |

The sampler's tests reproduce the Python SHAKE256 vectors for every n, eta
and q above, and all-zero and all-one streams (`make sampler-test`, vectors).

### Elliptic-curve engine

Cycle figures come from the block's testbench, from the START write's response
to the rise of `irq_o`, with entropy valid in every cycle.

| target or check | bound | result | make target (test) |
|---|---|---|---|
| E1: X25519 KEYGEN, ECDH | 120,000 | 112,334, 112,329 | `make ec-test` (target_e1) |
| E1: P-256 KEYGEN, ECDH | 200,000 | 162,238, 162,233 | `make ec-test` (target_e1) |
| E1: P-384 KEYGEN, ECDH | 400,000 | 355,694, 355,689 | `make ec-test` (target_e1) |
| E2: the same count for every scalar and point of a curve and command (edge scalars, the generator, random points), each operation from a reset | equal | equal on every curve and command | `make ec-test` (target_e2) |
| E3: flips reported, short campaign, one flip in each of 60 operations (detected / (detected + missed + hangs)) | 99% | 100% (23 detected, 0 missed, 37 no effect, 0 hangs) | `make ec-test` (fault_campaign) |
| E3: the same, full campaign, 2,000 operations (668 P-256, 666 P-384, 666 X25519) | 99% | 100% (813 detected, 0 missed, 1,187 no effect, 0 hangs) | `make ec-campaign` |
| E4: detection to ready for the next START or the retry started | 500 cycles | 134 at most | `make ec-test` (fault tests, fault_campaign) |
| ABORT to DONE with ERROR ABORTED | 500 cycles | 135 | `make ec-test` (abort_p256, abort_p384, abort_x25519) |
| multiplier latency alone, s = 8 and 12 | 90, 130 | 85 to 88, 123 to 126 | `make ec-test` (unit tb_ec_mul) |
| multiplier issue interval with four products in flight, s = 8 and 12 | 16, 24 | 16, 24 | `make ec-test` (unit tb_ec_mul) |
| multiplier quotient digit and a_i flips, every bit of every PE | none missed | none missed | `make ec-test` (unit tb_ec_mul) |
| E5: synthesis at 400 MHz, slow corner | no failing endpoint | worst +66.3 ps, 150,724 cells, 6 register-file macros | `make ec-synth-met` |
| sequencing proofs: no issue over a pending write, one write-back per issue, no RELEASE with a detection or an operation outstanding | proved | proved unbounded on a stand-in program; bounded to 17 cycles on the generated table; 11 of 11 cover points | `make ec-formal-ci` |
| bounded write-back latency on the stand-in program | proved | proved unbounded | `make ec-formal` (live) |
| planted faults: ten one-line faults and six deliberate test bugs | | 15 caught by their tests (M55 and M57 by a second test), 1 (M56) proved equivalent, none waived; the earlier figure of 16 caught counted three survivors as caught (see `doc/verification.rst`) | `make mutants` |
| line and branch coverage of `rtl/ec/`, 35 top-level tests and the multiplier bench | 90% | 99.3% of lines, 97.8% of branches; 40 of 48 cover-point bins | `make ec-coverage` (outside CI) |

The testbench's results match Python's `cryptography` package (X25519, and
ECDH and public keys on P-256 and P-384, over named seeds) and the RFC 7748
vectors of sections 5.2 and 6.1 (`make ec-test`, ops_* and vectors_rfc7748).
The program table's generator runs every program on an instruction model
against Python integers, and every CHECK of the table is shown to end an
operation (`make ec-test`, through `ec-prog`). Every top-level test also
passes from a random register and RAM state before reset. The full campaign
(39 minutes with three jobs) and the coverage run (88 minutes with three
jobs) were run on the current RTL.

`.ci/run` on a fresh clone of commit a832e6c with an empty HOME passed in
31.4 minutes on 8 cores with nothing else running, a little over the half
hour that CI aims at, and gave the test, coverage, proof and mutant figures
above again, with every row of the mutant table run and proved where it
survives its tests. The run of commit ac47393, before the mutant proofs, took
25.4 minutes. The elliptic-curve engine's coverage and full campaign run
outside CI. After lint and elaboration the checks run side by side.

## Known issues

- The DMA's write side keeps one open record, so the ring manager issues
  completion records one at a time.
- Word parity cannot see two flipped bits of one descriptor word in the
  hand-over register. Such a double flip in the hand-over cycle of a first
  attempt runs the job from the flipped word, because the column word is
  checked only before a retry. This lies outside the fault model of one
  flipped bit that the engine is specified and tested for.
- Single ECC errors are corrected and counted but not written back, so two
  upsets in one long-lived word become a double error.
- The ring proof is bounded (depth 24) at two rings and small index widths;
  the unbounded run did not finish.
- Masked sampler, formal: the output stream proof (`make sampler-formal`) runs
  at n = 4 and is bounded at depth 34 for the count and order properties and
  28 for all nine. It covers a whole polynomial to its beat n and two
  polynomials in flight with ABORT, but not a polynomial started after an
  ABORT that found one open (step 39), packets of more than one beat, SHORT
  and LONG packets, q other than 3,329 or the uniform source's own logic.
  Those are checked by the same properties in simulation only. The count and
  order properties are also proved unbounded by `make sampler-formal-unbounded`,
  outside CI: three of four runs of the same model proved them, in 1 to 20
  minutes of CPU, and one was stopped unfinished after 11 minutes. The
  properties are safety properties, so a polynomial that never ends breaks
  none of them.
- Masked sampler, leakage: a point fails when abs(t) exceeds 4.5 in both
  halves of the traces. The largest single-set figures of the short run, over
  millions of tests, are above 4.5 (5.90 on a register bit of the mask generator's state, 5.06 on a probe pair); `doc/sampler.rst` gives the
  reasoning. The register file, the mask generator and the uniform source get
  no glitch-extended probe of their own.
- Lattice engine layout: each path between two units is split between their
  layouts at a handover time, so the layouts together bound it, and minimum
  port delays give no hold credit (`syn/pnr/constraint.sdc`). With these
  budgets the large DMA misses setup at WC by 34.1 ps and the large
  scratchpad by 93.8 ps after two attempts (`make pnr-all`). Every failing
  path starts at an input port, and most of its delay is hold buffers that
  the 0 ps minimum input delay needs against these units' deep clock trees.
  The split holds only if the top delivers the clock edge to every unit's
  clock pin at the same time and its own gates and wires between units take
  at most 50 ps; the top's own register and gates are in no layout, and in
  the large build the crossings into the checker are checked only in the
  small build's layout.
- Masked sampler layout: hold at the fast corner is +4.9 ps with 71 ps of
  clock skew, against the 25 ps hold uncertainty that the engine's units
  justify (`make sampler-pnr`).
- Lattice engine, fault campaign: flip sites on the checker's Horner flag
  copies and on the ring manager's retry scrub registers were tried and are
  not in the campaign. With them the campaign misses no flip and hangs on
  none, but its retry checks fail in three jobs. A flip of the scrub's
  `state_q` moves it straight to its repair state, which fails the job from
  check registers left over from an earlier flip, and the retry fails as well
  because the scrub ignores a start in its ready state. A start that begins a
  new check from any state would mend it. In one job of the large build the
  detection comes one cycle before the store's first AWVALID, and the engine
  runs no retry where the testbench expects one; which side is right is not
  settled.
- The ID registers of the lattice engine and the sampler carry their names
  and not their release; only the elliptic-curve engine's carries it.
- Elliptic-curve engine, sign-off: only synthesis was run (`make
  ec-synth-met`, once). Layout, the equivalence of the synthesized and routed
  netlists and a netlist test from unknown values have no make target yet.
- Elliptic-curve engine, coverage: `make ec-coverage` takes about an hour
  and a half in Verilator, so it is outside CI, and it leaves out the vector
  lists, random operations, result_words, the targets and the campaign.
  Eight of the 48 cover-point bins are not hit: FAULT on P-256 KEYGEN, P-384
  KEYGEN and P-384 ECDH, a retry not taken after a second detection, and the
  CONVERSION, INVERSE, OUTPUT and READBACK causes. No directed test reaches
  them, so the target fails.
- Elliptic-curve engine, proofs: the three sequencing properties are proved
  unbounded on a short stand-in program that uses every instruction kind, and
  only to 17 cycles on the generated program table, which takes each command
  through its first instructions.
- Elliptic-curve engine, fault model: a flip of the adder's final carry ahead
  of its selection gives a result that is correct mod p but not reduced, with
  a matching residue, so the adder's own check does not see it; later checks
  must. An X25519 swap-bit flip alone is seen only by the compare of the two
  sequencer copies, because the x-only ladder cannot tell P from -P.
- Test runs that fail today are listed, with their reasons, in
  `dv/known_issues.txt` (none at present).
