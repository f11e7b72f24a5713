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
  up to seven per job, from four descriptor rings in memory.
- Parameter sets generated and checked on chip from p, psi, log2 n and the
  Montgomery constant.
- SECDED on every scratchpad and table word, residue codes mod 127 on every
  lane operation, duplicated address generation compared at every point of
  use, and evaluation at a secret root r = psi^(2t+1) of every operand and
  result.

The register map, descriptor, command and record formats are in
`doc/interface.rst`, the microarchitecture in `doc/architecture.rst`, the
verification plan in `doc/verification.rst` and the design review in
`doc/design_review.rst`. The C register header is `sw/include/ond_regs.h`.

## Running

```
make ci        # lint, elab and test: what continuous integration runs
make lint      # Verilator -Wall and slang on both builds
make elab      # the design read whole by the synthesis tool's checker
make test      # unit tests, top-level tests and target measurements
make mutants   # planted faults against the tests that should catch them
make synth     # synthesis of both builds at 400 MHz, slow corner
```

The tools behind these targets, their versions and which one runs each step
are listed in `tools/README.rst`.

## Measured results

See the table below; each figure names the make target that measured it.

## Known issues

See `dv/known_issues.txt` and the list below.
