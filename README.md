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
| full multiply, operands resident, n = 256 | 3,684 (small), 996 (large) | 3,674 | 980 | `make test` (target_multiply) |
| full multiply, operands resident, n = 512 | 8,036 | 8,026 | | `make test` (target_multiply) |
| butterflies busy in a forward NTT, n = 1,024 | 95% | | 98.3% | `make test` (target_busy) |
| result-changing flips reported, 2,000 jobs | 99% | 100% (1,117 of 1,117) | 100% (1,053 of 1,053) | `make test` (fault_campaign) |
| detection to next job start | 200 cycles | 131 | 131 | `make test` (fault_recovery) |

Both builds reproduce the Python vectors (galois NTT and a schoolbook
negacyclic product) for n of 256 and 512, and of 1,024 in the large build,
on three primes each, one just under the build's modulus limit
(`make test`, param_and_multiply). Line and branch coverage of the RTL over
the top-level tests is reported by `make coverage`, the bounded ring proof by
`make formal` and the planted faults by `make mutants`. Synthesis figures are
in `doc/synthesis.rst` (`make synth`).

## Known issues

- Timing: synthesis at 400 MHz on the ASAP7 slow corner does not close. The
  worst paths are the first stage of the Montgomery multiplier in the fault
  checker and in the large build's butterfly lanes, which its operand
  registers fan out to. The figures are in `doc/synthesis.rst`.
- Layout has been run unit by unit for the small build only, on an earlier
  version of the RTL (the full design is over 40,000 cells). The butterfly array routes clean and meets timing; the
  checker and twiddle store miss hold by a few picoseconds; the scratchpad
  fails detailed routing at its register-file macro pins. No equivalence check
  of a routed netlist has been run, and no gate-level simulation.
- A fault during a STORE leaves its destination partly written. The record's
  PARTIAL bit says so and the job is not retried, but the requirement of an
  untouched destination is not met (test store_fault_retry).
- In the fault campaign, a flip of the sequencer's store credit count hangs
  its job, which only a reset recovers; two late flips leave PARTIAL clear
  after 1,020 bytes were written, and a flip after a job's last store group
  is charged to the next job.
- Single ECC errors are corrected and counted but not written back, so two
  upsets in one long-lived word become a double error.
- The ring proof is bounded (depth 24) at two rings and small index widths;
  the unbounded run did not finish.
- The check copies survive synthesis because the synthesis script keeps
  equal registers apart; no test yet flips a copy in the synthesized netlist.
- Of the 30 planted faults (`make mutants`, table in `dv/mutants/table.tsv`),
  26 are caught, two survivors are waived as equivalent and two (M16, M26)
  survive without a test that kills them; `dv/mutants/known.txt` gives why.
- Test runs that fail today are listed, with their reasons, in
  `dv/known_issues.txt`.
