# Ishikawa-PKA

Ishikawa-PKA is an elliptic-curve public-key engine for short Weierstrass
curves over prime fields of 160 to 521 bits. Curve parameters are loaded at
run time into one of 16 contexts. Software submits 64-byte descriptors on up
to eight rings in host memory, and the engine runs up to 16 jobs at once on
four Montgomery multiplier lanes, writing a completion record per descriptor
in ring order. Build V verifies ECDSA signatures and runs raw field and
point commands. Build F adds signing, key agreement and key generation in
constant time, with a key store fed by a root of trust and an entropy input.
The RTL is Verilog-2005, with a SystemVerilog testbench, bound checkers and
an OpenSSL reference model.

```
 s_axil --> isk_regs --> isk_ring --(slot, descriptor)--> isk_seq --+-- MUL --> isk_mmul (4 lanes)
               | irq[7:0]    |                             |        +-- ALU --> isk_alu
               |             v                             |        +-- AUX --> isk_dma, isk_ctx,
 m_axi <-------+-------> isk_dma <------ operands -------> |                    isk_pre, isk_scal
                                           isk_opm (16 slots x 32 registers x 576 bits, 4 banks)
 s_key --> isk_key (build F: 32 key slots, KLD/KST, zeroize, slot scrub)
 s_rng --> isk_scal (build F: entropy queue, random draws, blinding, regular recoding)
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
top-level tests of both builds (curves up to 256 bits) on fixed seeds,
`nproc` at a time, and a short constant-time run on P-256 (`ct-short`), and
prints the totals; `dv/known_failures.txt` lists any test or top-level run
that fails today without failing the run. `make formal` runs the SymbiYosys proofs and
the equivalence proofs of surviving mutants, and `make mutants` runs the
table of deliberate one-line faults in `dv/mutants/mutants.tsv` against the
unit tests. Outside this run, `make test-top-long` runs the top-level tests
on curves wider than 256 bits (and every build V test on build F), `make ct`
compares the cycles of SIGN, ECDH and KEYGEN over many keys and nonces per
curve, `make perf` measures cycles per verification, `make perf-widths`
measures lane use at every width,
`make syn-lane` synthesizes one multiplier lane with the OpenROAD flow, and
`make synth` synthesizes each whole build and times it after the floorplan.
`make synth` fails on a latch or combinational loop in the synthesis logs and
on any figure missing from its report, and lists the worst failing paths of
each unit in `build/syn_top_v/reports/asap7/isk_top_v/base/isk_timing.txt`.
The test plan is in `doc/test_plan.rst`.

## Features

- Build V: ECDSA verification, public-key validation, point decompression
  for p = 3 mod 4, context load, raw field commands mod p or n (add,
  subtract, multiply, square, invert, exponentiate) and raw point commands
  (add, double, on-curve check, k P, s P + t Q).
- Build F (`isk_top_f`, file list `rtl/isk_f.f`) adds ECDSA signing, ECDH
  and key generation, a store of 32 keys of up to 576 bits loaded through
  `s_key` from a root of trust or by key generation and zeroized on command
  and on reset, and an entropy input `s_rng`. Secret scalars are blinded by a
  random multiple of n and recoded into regular signed windows, points are
  added with complete projective formulas from a random projective Z, tables
  are read whole and picked by selects, and a job slot's registers are
  scrubbed after every job that read a key or drew entropy.
- Curves over any prime of 160 to 521 bits, loaded at run time into 16
  contexts; the engine derives the Montgomery constants, checks the
  parameters and builds a 16-point table of G.
- Eight rings of 2 to 4,096 descriptors with two priority levels and
  weighted round-robin, per-ring in-flight limits, in-order completion and
  per-ring abort; one level interrupt per ring, coalesced by count and
  timeout; a 16-record error log of failed jobs and record writes.
- 16 jobs in flight on a microcoded sequencer with a per-job four-entry
  issue window and scoreboard, four CIOS Montgomery lanes of 256x64 bits per
  cycle, a modular ALU, and an operand memory of four one-port banks.
- AXI4 master with 8 reads and 4 writes outstanding, big-endian operands of
  any length and alignment, and per-job bus-error handling.

## Measured results

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| secp256k1 verify, 64 queued on one ring, amortized | 9,762 cycles | at most 11,250 | `make perf` |
| P-256 verify, 64 queued on one ring, amortized | 9,869 cycles | at most 11,250 | `make perf` |
| Multiplier lanes busy, secp256k1 / P-256 | 69.7% / 74.0% | at least 65% | `make perf` |
| Multiplier lane worst setup slack, ASAP7 slow corner, 450 MHz, after floorplan | +1,036 ps | 0 ps or more | `make syn-lane` |
| Multiplier lane size after synthesis | 292,241 cells, 40,586 um2 | none | `make syn-lane` |
| Multiplier lanes busy, 16 in flight, 192 bits (prime192v1) | 58.5% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 224 bits (secp224r1) | 72.8% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 256 bits (secp256k1) | 68.6% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 320 bits (brainpoolP320r1) | 84.6% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 384 bits (secp384r1) | 86.4% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 512 bits (brainpoolP512r1) | 89.8% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 521 bits (secp521r1) | 89.6% | at least 65% | `make perf-widths` |
| One lane fed continuously, 256 / 521 bits | 99.6% / 99.9% busy | none | `make test-mmul` |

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
- The error log and interrupt coalescing are checked by the unit tests of
  `isk_regs`, `isk_ring` and `isk_dma` only; no top-level test reads the
  error log or measures coalescing yet.
- The 65% lane-use target is missed at 192 bits: 58.5% measured by `make
  perf-widths` (every other width meets it). At N = 3 a product occupies a
  lane for only six cycles, so 16 jobs do not keep enough products in
  flight; no change has been tried yet.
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
- The whole-build figures are not measured: `make synth` has not yet run to
  the end on build V. Its lane synthesis passed the latch and loop check
  (292,241 cells, as in `make syn-lane`), but the synthesis of the rest of
  the build was still in technology mapping when this list was written, so the
  joined netlist, its floorplan timing and the failing paths by unit are
  still to come.
- `make synth` does not synthesize the whole build flat. A flat run of
  build V was stopped after more than 25 minutes in one coarse pass of Yosys
  (SHARE). A run that kept every module reached technology mapping after
  about 30 minutes and was stopped there, because elaboration gives each of
  the four lanes its own module and one lane alone took 43 minutes to
  synthesize on the same shared machine. The target therefore
  synthesizes the lane once, synthesizes the rest of the build module by
  module with the lane as a black box, and joins the two netlists for the
  floorplan. Logic is not optimized across module boundaries.
- The modulus table (32 x 576 bits, four read ports at once) and the ALU
  result queue (10 x 576 bits) are flop banks rather than macros, so `make
  synth` allows inferred arrays up to the 86,016-bit microcode ROM instead of
  the 4,096 bits the RAM wrapper is meant for.
- `make pnr` and the gate-level reset test are not set up.
- `make coverage` is not set up.
- The product proof of one multiplier lane (the `lane` task of `make
  formal-mmul`) does not finish within its time limit, and runs with one
  fixed modulus were stopped without a result; the digit, array, control
  and cover tasks pass.
  The product is checked in simulation by `make test-mmul`.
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
