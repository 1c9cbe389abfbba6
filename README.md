# Ishikawa-PKA

Ishikawa-PKA is an elliptic-curve public-key engine for short Weierstrass
curves over prime fields of 160 to 521 bits. Curve parameters are loaded at
run time into one of 16 contexts. Software submits 64-byte descriptors on up
to eight rings in host memory, and the engine runs up to 16 jobs at once on
four Montgomery multiplier lanes, writing a completion record per descriptor
in ring order. This repository holds build V (ECDSA verification and the raw
field and point commands) in Verilog-2005, with a SystemVerilog testbench,
bound checkers and an OpenSSL reference model.

```
 s_axil --> isk_regs --> isk_ring --(slot, descriptor)--> isk_seq --+-- MUL --> isk_mmul (4 lanes)
               | irq[7:0]    |                             |        +-- ALU --> isk_alu
               |             v                             |        +-- AUX --> isk_dma, isk_ctx,
 m_axi <-------+-------> isk_dma <------ operands -------> |                    isk_pre, isk_scal
                                           isk_opm (16 slots x 32 registers x 576 bits, 4 banks)
```

## Documents

- `doc/interface.rst`: ports, registers, rings, descriptors, operations,
  status codes, ordering and reset, as software and an integrator see them.
- `doc/microarchitecture.rst`: the units and the protocols between them.
- `doc/microcode.rst`: the micro-op assembly language and the programs.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `sw/isk_regs.h`: the register header for software.

## Building and testing

You need Verilator 5, Yosys with read_slang, slang, SymbiYosys, Python 3 and
OpenSSL 3 with its headers (Debian's libssl-dev). The test command is:

    make lint elab test formal mutants  # test command

`make lint` runs Verilator -Wall and slang on each build, and `make elab`
elaborates each build in Yosys and rejects latches, combinational loops and
undriven or multiply driven nets. `make test` runs every unit test and the
top-level tests (curves up to 256 bits) on fixed seeds, `nproc` at a time,
and prints the totals; `dv/known_failures.txt` lists any test that fails
today without failing the run. `make formal` runs the SymbiYosys proofs and
the equivalence proofs of surviving mutants, and `make mutants` runs the
table of deliberate one-line faults in `dv/mutants/mutants.tsv` against the
unit tests. Outside this run, `make test-top-long` runs the top-level tests
on curves wider than 256 bits, `make perf` measures cycles per verification,
and `make syn-lane` synthesizes one multiplier lane with the OpenROAD flow.
The test plan is in `doc/test_plan.rst`.

## Features

- Build V: ECDSA verification, public-key validation, point decompression
  for p = 3 mod 4, context load, raw field commands mod p or n (add,
  subtract, multiply, square, invert, exponentiate) and raw point commands
  (add, double, on-curve check, k P, s P + t Q).
- Curves over any prime of 160 to 521 bits, loaded at run time into 16
  contexts; the engine derives the Montgomery constants, checks the
  parameters and builds a 16-point table of G.
- Eight rings of 2 to 4,096 descriptors with two priority levels and
  weighted round-robin, per-ring in-flight limits, in-order completion and
  per-ring abort; one level interrupt per ring.
- 16 jobs in flight on a microcoded sequencer with a per-job four-entry
  issue window and scoreboard, four CIOS Montgomery lanes of 256x64 bits per
  cycle, a modular ALU, and an operand memory of four one-port banks.
- AXI4 master with 8 reads and 4 writes outstanding, big-endian operands of
  any length and alignment, and per-job bus-error handling.

## Measured results

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| secp256k1 verify, 64 queued on one ring, amortized | 9,089 cycles | at most 11,250 | `make perf` |
| P-256 verify, 64 queued on one ring, amortized | 9,566 cycles | at most 11,250 | `make perf` |
| Multiplier lanes busy, secp256k1 / P-256 | 74.8% / 76.4% | at least 65% | `make perf` |
| Multiplier lane worst setup slack, ASAP7 slow corner, 450 MHz, after floorplan | +1,036 ps | 0 ps or more | `make syn-lane` |
| Multiplier lane size after synthesis | 292,241 cells, 40,586 um2 | none | `make syn-lane` |
| Multiplier lanes busy, 16 in flight, 192 bits (prime192v1) | 65.7% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 224 bits (secp224r1) | 75.6% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 256 bits (secp256k1) | 74.2% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 320 bits (brainpoolP320r1) | 87.0% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 384 bits (secp384r1) | 88.1% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 512 bits (brainpoolP512r1) | 90.4% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 521 bits (secp521r1) | 91.2% | at least 65% | `make perf-widths` |
| One lane fed continuously, 256 / 521 bits | 100.0% / 100.0% busy | none | `make test-mmul` |

`make perf-widths` loads each curve and runs 32 verifications with 16 in
flight on one ring; every result is checked against the reference model.

The lane figure is from synthesis and floorplan only: no placement, an ideal
clock and no wire load, so it is no sign-off result.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a test
that does not pass, with its reason.

- Build F is not built: ECDSA signing, ECDH, key generation, the key store,
  the s_key and s_rng ports, the constant-time routines and blinding. Its
  opcodes complete with BAD_OPCODE. The rules for a zeroize during an s_key
  message and for raw k P in build F are in `doc/design_review.rst`.
- The error log and interrupt coalescing by count and timeout are not built;
  their register offsets are reserved and read as zero.
- The 65% lane-use target is met at 192 bits with little margin: 65.7% by
  `make perf-widths`. At this width the ALU rather than the lanes limits the
  rate, so a doubling reordered to save one ALU step on its dependent chain
  at the cost of one more ALU micro-op lowered lane use (62.6% against 64.5%
  in the 192-bit run of `make perf-widths`, before the banks were offset by
  slot) and was not kept.
- A lane takes 6 cycles from accepting an MMUL to its first step at nw <= 4
  (`make test-mmul`) against the plan's 4, because it reads both sources
  through one read port with a read latency of 3 cycles.
- `make syn-lane` has not been run since the lane started a product as its
  last operand beat lands and offered results from its resolve stage, which
  puts the result select in the write data path; the slack and size above
  are from the lane before that change. The bank order and the slot offset
  in the operand memory add logic ahead of its arbiters, and the operand
  memory has no synthesis run.
- Curves wider than 256 bits run in `make test-top-long`, outside the
  per-change test run, because a single job on them takes millions of
  simulated cycles (a lane interleaves six products, so one dependent chain
  advances one step every six cycles). Of those runs, verification on
  secp384r1 and brainpoolP320r1, raw commands on brainpoolP320r1 and the
  random mix with secp384r1 passed; the P-521 and brainpoolP512r1 runs of
  `make test-top-long` and its mid-job abort on P-521 were started but not
  run to the end. Context loads and 32 verifications each on
  brainpoolP320r1, secp384r1, brainpoolP512r1 and secp521r1 passed in
  `make perf-widths`.
- The ALU gathers all beats of an operand and computes at full width rather
  than one beat per cycle with carries between beats; its timing and area at
  450 MHz are not measured.
- A multiplier lane holds about 21,000 flops of per-phase operand and
  modulus buffers; a shared operand pool would roughly halve that.
- Only the multiplier lane has been synthesized. `make synth` for the whole
  builds, `make pnr` and the gate-level reset test are not set up.
- `make coverage` is not set up.
- The DMA unit test does not show the 4 KB rule on read bursts: a copy with
  the read page limit removed still passed.
- The verify program's Q table and the point routines assume points of
  prime order: a doubling that meets y = 0 inside a table build is not
  caught before the final affine conversion.
- A NEXTD can wait behind a queued recoding in the scalar unit, because both
  share one issue port and one operand queue.
- Mutant M04 (which idle lane takes a new product) survives and is waived in
  `dv/mutants/waivers.txt`: the choice is free by design. Five survivors are
  proved equivalent in `dv/eqy`.
- The unit testbenches of the context store, preparation and scalar units
  each carry their own operand-memory model; one shared model would remove
  the repetition.
- The run of `make lint elab test formal mutants` took about 30 minutes on 8
  cores; on a 2-core machine it would take roughly three times as long.
