# Ondangwa-NTT

A fault-checked lattice polynomial engine for post-quantum key exchange and
signatures, written in SystemVerilog for the public-key block of a
root-of-trust chip. It runs negacyclic multiplies, multiply-accumulates and
number theoretic transforms over run-time primes, and it evaluates every
polynomial at a secret root of x^n + 1 so that a result touched by a fault is
reported instead of released.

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
- A progress watchdog, so that no single flip hangs the engine, and faults
  outside a job counted without failing the next one.

## Running

```
make ci          # lint, elab, test, formal, coverage and mutants: what continuous integration runs
make lint        # Verilator -Wall and slang on both builds
make elab        # the design read whole by the synthesis tool's checker
make test        # unit and top-level tests, also from a random start state, and the targets
make formal      # bounded proof of the ring manager and its cover points
make coverage    # line, branch and cover-point coverage of the tests
make mutants     # planted faults against the tests that should catch them
make synth       # synthesis of both builds at 400 MHz, slow corner (release check)
make pnr-all     # layout of every unit of both builds (release check)
make equiv       # each synthesized build proved equal to its RTL (release check)
make equiv-pnr   # each routed unit proved equal to its RTL (release check)
make gls flips   # a multiply on each synthesized netlist from unknown values,
                 # and one flip of each kind of check copy in it (release checks)
make sampler-signoff  # the masked sampler's synthesis, layout, equivalence and
                      # netlist test (release checks)
```

`.ci/run` installs what the checks use and runs `make ci`. The tools behind
these targets, their versions and which one runs each step are listed in
`tools/README.rst`. The layout targets need an OpenROAD-flow-scripts
installation in `FLOW_HOME`.

## Measured results

Cycle figures come from the top-level testbench with the memory model at a
read latency of 10 cycles and no backpressure, measured from the doorbell
write to the last beat of the job's completion record.

| target | bound | small | large | make target (test) |
|---|---|---|---|---|
| full multiply, operands resident, n = 256 | 3,684 (small), 996 (large) | 3,678 | 984 | `make test` (target_multiply) |
| full multiply, operands resident, n = 512 | 8,036 | 8,030 | | `make test` (target_multiply) |
| butterflies busy in a forward NTT, n = 1,024, doorbell to record | 95% | | 95.24% (98.08% from the first lane issue) | `make test` (target_busy) |
| flips reported, 2,000 jobs (detected / (detected + missed + hangs)) | 99% | 100% (1,044 detected, 0 missed, 956 no effect, 0 hangs) | 100% (932 detected, 0 missed, 1,068 no effect, 0 hangs) | `make test` (fault_campaign) |
| detection to next job start | 200 cycles | 131 | 131 | `make test` (fault_recovery) |

A detected flip counts in the campaign figure whether or not it would have
changed the result, because the engine stops the job first.

Both builds reproduce the Python vectors (galois NTT and a schoolbook
negacyclic product) for n of 256 and 512, and of 1,024 in the large build,
on three primes each, one just under the build's modulus limit
(`make test`, param_and_multiply). Every top-level test also passes from a
random register and RAM state before reset (`make test`).

| check | result | make target |
|---|---|---|
| line and branch coverage, both builds merged | 98.7% of lines, 98.3% of branches, 25 of 25 cover-point bins | `make coverage` |
| ring manager proof | bounded to depth 24, passes; 8 of 8 cover points | `make formal` |
| planted faults (30) | 28 caught, 2 waived as equivalent | `make mutants` |
| synthesis at 400 MHz, slow corner | fails the report by 69.5 ps (small) and 102.4 ps (large); see known issues | `make synth` |
| layout of every unit, both builds | every net routed, no DRC, setup and hold met at both corners | `make pnr-all` |
| each routed unit equal to its RTL | proved for all 16, four with the reference's unknowns taken as don't care | `make equiv-pnr` |
| each synthesized build equal to its RTL | proved for both | `make equiv` |
| multiply on each synthesized netlist from unknown values, and one flip of each kind of check copy in it | pass | `make gls flips` |

The layout, equivalence and netlist results were measured on the RTL before
the last fixes of the DMA, the sequencer and the residue predictor (see
known issues). The large build's butterfly array and checker were laid out
at reduced size (one lane, one lane group), and its DMA and scratchpad,
which are over 40,000 cells, were laid out whole. The per-unit figures are in
`doc/synthesis.rst`, and the verification figures in `doc/verification.rst`.

`.ci/run` on a fresh clone with an empty HOME took 30 minutes on 8 cores,
while other test runs shared the machine.

## Known issues

- Timing: the synthesis timing report does not meet 400 MHz in either build
  after two rounds of RTL timing fixes. The last runs on the final RTL fail
  by 69.5 ps (small, ring manager completion claim) and 102.4 ps (large,
  checker Horner add); the best figures were +142.7 ps (small) and −6.7 ps
  (large). The failing endpoints move between units from one run to the
  next on unchanged RTL, and the layout estimate and every unit's layout
  meet the clock. `doc/synthesis.rst` has the figures.
- Layout and equivalence are of the RTL before the last fixes: the DMA's
  read-back of staging and its registered staging write, the sequencer's
  registered load residue and commit start, and the predictor's early
  quotient. They have not been run again on the final RTL.
- Single ECC errors are corrected and counted but not written back, so two
  upsets in one long-lived word become a double error.
- The ring proof is bounded (depth 24) at two rings and small index widths;
  the unbounded run did not finish.
- After a DMA count disagreement the DMA withdraws a VALID still held when
  it restarts its counts, which the AXI4 protocol does not allow; this
  follows only a detected fault.
- Test runs that fail today are listed, with their reasons, in
  `dv/known_issues.txt` (none at present).
