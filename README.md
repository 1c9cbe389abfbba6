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
on any figure missing from its report, prints the slack, cells, area and
flops of each unit, and lists the worst failing paths of each unit with their
logic depth in `build/syn_top_<build>/reports/asap7/isk_top_<build>/base/isk_timing.txt`.
`SYNTH_TIMING_STAGE=1_synth` times the joined netlist as synthesized instead
of after the floorplan.
The test plan is in `doc/test_plan.rst`.

`make coverage` builds copies of the unit-test and top-level simulators with
Verilator's line and user coverage in `build/cov`, runs every unit test that
simulates RTL and the top-level runs of `test-top` and `test-top-f`, and
reports line and branch coverage of each module in `rtl/` and the hits of the
cover points of the test plan. It fails below 90% of lines or branches, on a
cover point never hit and on a failing run, and it is not yet part of the
test command. On a reduced run of every unit test and 15 top-level runs
(random, verify, field_raw, abort, bus_error, desc_error, errlog_overflow and
coal_ack_race on `isk_top_v`, and keyed, key_zeroize, rng_pause, rng_abort,
key_errors, verify and bus_error on `isk_top_f`), `make coverage` measured
84.8% of lines and 77.7% of branches and hit 35 of the 36 cover points (not
`cover_long_wait`). Most of the gap is in the microcode ROM, whose words were
63.8% reached, and every other module reached at least 94% of its branches.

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
| secp256k1 verify, 64 queued on one ring, amortized | 9,055 cycles | at most 11,250 | `make perf` |
| P-256 verify, 64 queued on one ring, amortized | 9,502 cycles | at most 11,250 | `make perf` |
| Multiplier lanes busy, secp256k1 / P-256 | 75.1% / 76.9% | at least 65% | `make perf` |
| Multiplier lanes busy, 16 in flight, 192 bits (prime192v1) | 66.4% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 224 bits (secp224r1) | 76.9% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 256 bits (secp256k1) | 74.9% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 320 bits (brainpoolP320r1) | 87.3% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 384 bits (secp384r1) | 88.2% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 512 bits (brainpoolP512r1) | 90.8% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 521 bits (secp521r1) | 91.2% | at least 65% | `make perf-widths` |
| One lane fed continuously, 256 / 521 bits | 100.0% / 100.0% busy | none | `make test-mmul` |
| SIGN on P-256, one job in flight, 4 jobs | 226,191 cycles each | identical counts | `make ct-short` |
| KEYGEN on P-256, one job in flight, 4 jobs | 201,852 cycles each | identical counts | `make ct-short` |
| ECDH on P-256, one job in flight, 5 jobs | 227,730 cycles each | identical counts | `make ct-short` |
| Multiplier lane worst setup slack, ASAP7 slow corner, 450 MHz, after floorplan | +1,036 ps | 0 ps or more | `make syn-lane` |
| Multiplier lane size after synthesis | 292,241 cells, 40,586 um2 | none | `make syn-lane` |
| Build V worst setup slack, ASAP7 slow corner, 450 MHz, after floorplan | +71 ps | 0 ps or more | `make synth` |
| Build V total negative slack, same corner | 0 ps | 0 ps | `make synth` |
| Build V size after floorplan | 1,955,361 cells, 299,597 um2, 248,751 flops | none | `make synth` |
| Build F worst setup slack, ASAP7 slow corner, 450 MHz, after floorplan | +0.5 ps | 0 ps or more | `make synth` |
| Build F total negative slack, same corner | 0 ps | 0 ps | `make synth` |
| Build F size after floorplan | 2,023,416 cells, 312,156 um2, 255,966 flops | none | `make synth` |

`make perf-widths` loads each curve and runs 32 verifications with 16 in
flight on one ring, and every result is checked against the reference
model. Both it and `make perf` were last run on the design with build F,
the idle restarts and the scalar unit's kill input. At 192 bits the 32
verifications took 6,221 cycles each, at 521 bits 109,325. `make ct-short` runs five jobs per operation and counts cycles from
a job's first to its last issued micro-op; in SIGN and KEYGEN the fifth job
forces a redraw and is reported apart (226,522 and 202,183 cycles).
Its AXI slave answers reads and write responses oldest first. The 4-cycle
spread that ECDH showed before came from the slave alone: at full speed it
still interleaved the beats of the two peer-point reads (two AXI IDs) in a
random order, which moved the first compare after the loads by up to 4
cycles. Engine state did not cause it.

`make ct CT_N=5 CT_REDRAW=8` ran five jobs per curve and operation with
one job in flight. In SIGN and KEYGEN the fifth job is made to draw a zero
first, so it draws again and is left out. In every run the other jobs took
identical cycles and issued identical micro-ops at identical cycles, and
every result was checked against the reference model. The figures are cycles from a job's first to
its last issued micro-op.

| Curve | SIGN | ECDH | KEYGEN |
| --- | --- | --- | --- |
| secp256k1 | 173,704 | 168,735 | 147,853 |
| P-256 (prime256v1) | 226,191 | 227,730 | 201,852 |
| brainpoolP256r1 | 229,142 | 227,522 | 206,987 |
| P-384 (secp384r1) | 760,160 | 754,354 | 655,114 |
| brainpoolP384r1 | 792,355 | 783,272 | 702,499 |
| P-521 (secp521r1) | 2,054,395 | 2,018,868 | 1,743,375 |
| brainpoolP512r1 | 1,314,163 | 1,290,418 | 1,158,567 |

The lane figures are from synthesis and floorplan only (no placement, an
ideal clock and no wire load), so they are no sign-off result, and they
predate the lane latency changes listed below.

The build V figures come from one lane synthesized once and joined to the
rest of the build, which was synthesized around the four lanes as black
boxes. The joined netlist was floorplanned, the flow's timing repair
resized cells and swapped pins (no buffering), and the result was timed
with ideal clocks, no placement and no wire load, so it is no sign-off
result either. The table below splits the figures by unit, where a unit's
slack is that of the paths ending in its registers and macros and `top`
holds the glue outside the units.

| Unit | Worst slack | Total negative slack | Failing endpoints | Cells | Area (um2) | Flops |
| --- | --- | --- | --- | --- | --- | --- |
| `u_regs` | +1,177 ps | 0 ps | 0 | 25,228 | 3,187 | 3,465 |
| `u_ring` | +620 ps | 0 ps | 0 | 74,826 | 9,779 | 11,692 |
| `u_dma` | +806 ps | 0 ps | 0 | 49,535 | 6,683 | 7,466 |
| `u_seq` | +71 ps | 0 ps | 0 | 146,428 | 16,860 | 9,669 |
| `u_ctx` | +691 ps | 0 ps | 0 | 236,433 | 53,402 | 25,308 |
| `u_pre` | +870 ps | 0 ps | 0 | 18,207 | 2,370 | 2,175 |
| `u_scal` | +846 ps | 0 ps | 0 | 35,342 | 5,558 | 4,501 |
| `u_mmul` (four lanes) | +618 ps | 0 ps | 0 | 1,169,764 | 162,448 | 160,064 |
| `u_alu` | +671 ps | 0 ps | 0 | 165,235 | 22,311 | 20,392 |
| `u_opm` | +861 ps | 0 ps | 0 | 34,363 | 17,000 | 4,019 |
| `top` | +1,545 ps | 0 ps | 0 | 0 | 0 | 0 |

The tightest paths run from a lane's phase flags through the multiplier's
ready to the 16 job scoreboards of `u_seq`. Timed as synthesized, before the
floorplan's repair, build V missed by 62 ps on 38 of them
(`SYNTH_TIMING_STAGE=1_synth`). The first synthesis of the whole build
missed by 537 ps over 2,161 endpoints, because each lane formed its ready in
its phase search behind the issued word count; the lane now forms ready and
idle from its phase flags alone. The floorplan run took about 12 minutes on
a loaded machine, the lane about 40 minutes to synthesize and the rest of
build V around it about 61 minutes.
These build V figures are for the RTL just before the idle restarts of the
lanes' modulus caches, the operand-memory orders and the scalar unit's
ports, and before the scalar unit's kill input.

Build F was synthesized the same way on the current RTL, with the key store
timed as unit `g_key.u_key`:

| Unit | Worst slack | Total negative slack | Failing endpoints | Cells | Area (um2) | Flops |
| --- | --- | --- | --- | --- | --- | --- |
| `u_regs` | +1,156 ps | 0 ps | 0 | 24,283 | 3,093 | 3,467 |
| `u_ring` | +610 ps | 0 ps | 0 | 73,875 | 9,716 | 11,692 |
| `u_dma` | +819 ps | 0 ps | 0 | 51,591 | 6,790 | 7,466 |
| `u_seq` | +0.5 ps | 0 ps | 0 | 149,411 | 17,262 | 10,101 |
| `u_ctx` | +748 ps | 0 ps | 0 | 224,940 | 52,961 | 25,308 |
| `u_pre` | +934 ps | 0 ps | 0 | 18,322 | 2,350 | 2,175 |
| `u_scal` | +629 ps | 0 ps | 0 | 98,794 | 13,708 | 9,990 |
| `u_mmul` (four lanes) | +709 ps | 0 ps | 0 | 1,174,743 | 162,674 | 160,064 |
| `u_alu` | +731 ps | 0 ps | 0 | 164,476 | 22,233 | 20,392 |
| `u_opm` | +927 ps | 0 ps | 0 | 33,944 | 16,994 | 4,019 |
| `g_key.u_key` | +679 ps | 0 ps | 0 | 9,037 | 4,374 | 1,292 |
| `top` | +1,545 ps | 0 ps | 0 | 0 | 0 | 0 |

Timed as synthesized (`SYNTH_TIMING_STAGE=1_synth`), build F misses by
334 ps, with a total of -224,395 ps over 1,930 endpoints, all in the job
scoreboards of `u_seq`. The worst path starts at the entropy queue count of
`u_scal`, whose compare forms that unit's ready, and runs through the
sequencer's issue choice into the scoreboards, 44 cells deep. It is the
same logic in `u_seq` that limits build V behind the lanes' ready. The
floorplan's timing repair resized 38 cells and swapped pins on 16 to reach
+0.5 ps. The lane took 44 minutes to synthesize and the rest of
build F 92 minutes beside it, and the floorplan 9 minutes, on a machine
also running simulations.

`make test-top-long-f` ran all 55 of its runs on the current RTL, and all
passed: the keyed jobs on brainpoolP256r1, P-384, brainpoolP384r1,
brainpoolP512r1 and P-521, and every build V run on `isk_top_f` without the
256-bit limit, the random mix and the wide-curve parts of field_raw,
verify, ctx_load and even_order included. The longest runs were the keyed
jobs on P-521 (5,012 s) and brainpoolP512r1 (4,606 s) and raw field commands
on brainpoolP512r1 (3,971 s), with four to eight runs at a time on a
machine also running a synthesis. The coalescing runs in it used the
testbench's register model from before `coal_write_timing` was added.
The 13 build V runs of `make test-top-long` also all passed on the current
RTL, among them verification, raw field commands and the mid-job abort on
secp521r1 and raw field commands on brainpoolP512r1, the longest taking
4,836 s of wall time with five runs at a time beside a full test run.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a test
that does not pass, with its reason.

- `make ct` has been run with five jobs per curve and operation, not the
  1,000 keys and nonces per curve that the constant-time target names: a
  P-256 job simulates in about a minute and a P-521 job in about 15
  minutes here, so the full run would take weeks of simulation on this
  machine.
- `make test-top-long-f` and `make test-top-long` run the default goal
  (the whole test run) when their list of runs is set empty, because the
  list is passed to a nested make without a check.
- Some state still carries from one job to the next: the DMA's AR
  round-robin pointer and its choice of load context, and each lane's
  free-running phase counter, against which the lane aims a new product.
  `make ct-short` finds no effect of them on P-256, but nothing rules them
  out on other curves.
- Only the ring abort's kill reaches the scalar unit. A job killed by
  another unit's failing status while its RND or SCAL BLIND waits for
  entropy still waits for entropy words before it completes. The abort of
  such a job ends the wait.
- ECDH gives wrong results on curves of even order, which CTX_LOAD
  accepts: a peer T of order two completes with INFINITY for an odd key,
  where d T = T (raw k T gives T), and a random peer gives the x of
  (d + lambda n) Q, because n is not the peer's order
  (`ecdh_even_order` in `make test-top-f`, listed in
  `dv/known_failures.txt`). The interface specification defines keyed jobs
  only on curves of prime order, and the engine does not check the order.
- The secret-register checker tracks only registers that a KLD wrote.
  Copies of key-derived values, nonces and KEYGEN's key are covered only by
  the check that a whole SCRUB of the slot precedes the completion.
- Build V meets 450 MHz only after the floorplan's resizing, with 71 ps of
  slack on the path from a lane's phase flags through the multiplier's ready
  to the sequencer's 16 job scoreboards. Placement and wires will take more
  than that, so the path will probably need a register (a one-entry buffer
  at the multiplier's issue port, at the cost of a cycle of MMUL latency)
  before `make pnr`. Build V has not been synthesized again since the idle
  restarts and the scalar unit's kill input.
- Build F meets 450 MHz after the floorplan's resizing with +0.5 ps of
  slack, and misses by 334 ps as synthesized, from the scalar unit's ready
  through the sequencer's issue choice into its 16 job scoreboards. The
  sequencer needs a registered issue decision (or a one-entry buffer behind
  each unit's ready) before `make pnr`. A
  flat synthesis and one that keeps every module, lanes included, were each
  stopped after 25 to 30 minutes, which is why `make synth` joins a lane
  synthesized once.
- The modulus table (32 x 576 bits, four read ports at once) and the ALU
  result queue (10 x 576 bits) are flop banks rather than macros, so `make
  synth` allows inferred arrays up to the size of the microcode ROM.
- `make syn-lane` has not been run since the lane started a product as its
  last operand beat lands and offered results from its resolve stage, and
  the operand memory's bank order and slot offset have no synthesis run.
- A lane takes 6 cycles from accepting an MMUL to its first step at
  nw <= 4 against the plan's 4, because it reads both sources through one
  read port, and the ALU takes about 14.5 cycles from issue to done under
  load against the plan's 8. At 192 bits the ALU limits the rate, so the
  65% lane-use target is met there with little margin.
- `make pnr` and the gate-level reset test are not set up.
- `make coverage` is not yet in the test command, and it has run only on a
  reduced list (every unit test and 15 top-level runs): 84.8% of lines and
  77.7% of branches against the 90% target, mostly from the microcode ROM's
  words (63.8%), with `cover_long_wait` never hit. P = Q and P = -Q on the
  variable-time path have no cover point, because they are microcode
  branches that no checker sees, and the status cover points are also hit
  by the ring unit test, whose testbench chooses the statuses.
- The product proof of one multiplier lane (`make formal-mmul`) covers
  8-bit words and two-word moduli, one multiplication after reset, bounded
  at 67 steps. Its recurrence tasks write a b and q m as sums of 8 by 8 word
  products, and that such a sum equals the integer product is not proved by
  a tool. `make test-mmul` asserts the product property in simulation at
  64-bit words.
- The ALU gathers all beats of an operand and computes at full width rather
  than one beat per cycle with carries between beats.
- A multiplier lane holds about 21,000 flops of per-phase operand and
  modulus buffers; a shared operand pool would roughly halve that.
- VERIFY and CTX_LOAD assume points of prime order; the raw point commands
  handle points of even order.
- The testbench's coalescing model holds only the value after a register
  write, so it leaves unchecked an s_axil read taken at the edge after the
  write; `coal_write_timing` checks those reads directly. The unit test of
  the error log does not read at the edge after a CLEAR or a POP.
- Of the 38 rows of the mutant table, `make mutants` kills 32, and six
  survivors (M10, M19, M27, M29, M30, M37) are proved equivalent in
  `dv/eqy`. None is waived.
- `make lint elab test formal mutants` took 55 and 71 minutes in two runs
  on this 8-core machine while long simulations and a synthesis ran beside
  it at lower priority, against the ten minutes that lint, test and elab
  aim at. The slowest top-level run (the random mix) simulates
  about 4,500 cycles per second and needs about 1,100 s alone, so each
  top-level run has a 2,400 s wall-clock limit; on a 2-core machine the
  whole run would take several times longer.
