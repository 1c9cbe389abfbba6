# Ishikawa-PKA

Ishikawa-PKA is an elliptic-curve public-key engine for short Weierstrass,
twisted Edwards and Montgomery curves over prime fields of 160 to 521 bits.
Curve parameters are loaded at run time into one of 16 contexts. Software submits 64-byte descriptors on up
to eight rings in host memory, and the engine runs up to 16 jobs at once on
four Montgomery multiplier lanes, writing a completion record per descriptor
in ring order. Build V verifies ECDSA signatures and runs raw field and
point commands. Build F adds signing, key agreement and key generation in
constant time, with a key store fed by a root of trust and an entropy input.
The RTL is Verilog-2005, with a SystemVerilog testbench, bound checkers and
an OpenSSL reference model.

The `VERSION` register reads 0x00010001 (release 1.1), which adds RSA
modular exponentiation (MODEXP) to release 1.0. Two of release 1.1's
sign-off targets were missed after two attempts each: the multiplier lane's
routed layout with long mode, which the known issues list, and the test
command's 30-minute target, which the present tree meets on 8 cores, as it
meets the 90-minute target on two. The Edwards and Montgomery forms of release
1.2 are in progress: contexts of both forms, their raw point commands and
ED_VERIFY run in both builds, and build F's EdDSA and XDH operations are not
built yet (see the known issues).

```
 s_axil --> isk_regs --> isk_ring --(slot, descriptor)--> isk_seq --+-- MUL --> isk_mmul (4 lanes, long stores)
               | irq[7:0]    |                             |        +-- ALU --> isk_alu
               |             v                             |        +-- AUX --> isk_dma, isk_ctx,
 m_axi <-------+-------> isk_dma <------ operands -------> |                    isk_pre, isk_scal
                                           isk_opm (16 slots x 32 registers x 576 bits, 4 banks)
 s_key --> isk_key (build F: 32 key slots, KLD/KST, zeroize, slot scrub)
 s_rng --> isk_scal (build F: entropy queue, random draws, blinding, regular recoding)
```

## Features

- Build V (`isk_top_v`, file list `rtl/isk_v.f`): ECDSA verification,
  public-key validation, point decompression for p = 3 mod 4, context load,
  raw field commands mod p or n (add, subtract, multiply, square, invert,
  exponentiate) and raw point commands (add, double, on-curve check, k P,
  s P + t Q).
- Build F (`isk_top_f`, file list `rtl/isk_f.f`) adds ECDSA signing, ECDH
  and key generation in constant time, a store of 32 keys loaded through
  `s_key` or by key generation and zeroized on command and on reset, and an
  entropy input `s_rng`. Secret scalars are blinded by a random multiple of
  n and recoded into regular signed windows, points are added with complete
  projective formulas from a random projective Z, and a job slot's
  registers are scrubbed after every job that read a key or drew entropy.
- MODEXP in both builds: b^e mod m for an odd m of 3 to 4,096 bits and
  operands of any byte length, with RANGE and MODULUS checks in a fixed
  order. Each MODEXP binds half or all of a multiplier lane's 192-row
  long-operand store for its run, and its Montgomery products share the
  lane's array with elliptic-curve products. Rings can be marked long, and
  `LONG_LIMIT` bounds the job slots that long rings hold. Build F treats e
  as secret: every digit is multiplied, so the cycle count depends only on
  the word count of m and the length of e, and the job slot is scrubbed.
- Twisted Edwards (a = -1) and Montgomery contexts beside the short
  Weierstrass ones, chosen by the form flags of CTX_LOAD, with the cofactor
  of the curve. The engine checks each form's conditions (d not a square,
  A^2 not 4, n G at the neutral element or at infinity, and for Montgomery
  curves h n inside the Hasse interval). The raw point commands take affine
  Edwards points, and PMUL on a Montgomery context runs the x-only ladder
  on the u-coordinate, twist points included. ED_VERIFY checks Ed25519
  signatures with the host's digest and returns OpenSSL's verdict on every
  input, on both builds.
- Curves over any prime of 160 to 521 bits in 16 contexts. The engine
  derives the Montgomery constants, checks the parameters and builds a
  16-point table of G.
- Eight rings of 2 to 4,096 descriptors with two priority levels, weighted
  round-robin, in-order completion and per-ring abort. One interrupt per
  ring, coalesced by count and timeout, and a 16-record error log.
- 16 jobs in flight on a microcoded sequencer with a four-entry issue window
  and scoreboard per job, four CIOS Montgomery lanes of 256x64 bits per
  cycle, a modular ALU and an operand memory of four one-port banks.
- AXI4 master with 8 reads and 4 writes outstanding, big-endian operands of
  any length and alignment, and per-job bus-error handling.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, rings, descriptors, operations, status codes, ordering and reset |
| `doc/microarchitecture.rst` | the units and the protocols between them |
| `doc/microcode.rst` | the micro-op assembly language and the programs |
| `doc/test_plan.rst` | the tests, proofs, mutants and cover points |
| `doc/signoff.rst` | how each figure below is measured, what it covers, and the detailed results |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `sw/isk_regs.h` | the register header for software |

## Building and testing

You need Verilator 5, Yosys with read_slang, slang, SymbiYosys with Yices,
Bitwuzla and Boolector, eqy, Icarus Verilog, Python 3, ccache and OpenSSL 3
with its headers (Debian's libssl-dev), and the OpenROAD flow in
`$FLOW_HOME` for synthesis and layout. The test command is:

    make lint elab test formal mutants  # test command

`.ci/run` installs the packages, checks the tools and runs it. The phases
share one pool of `nproc` jobs (set `JOBS` to change it), the longest checks
start first, and each phase prints its own totals, so a failure in any
phase fails the command. Every Verilator model is compiled through ccache in
`build/ccache`. On a machine with less than 20 GB of memory the whole-top
compiles run one at a time, and so do the sequencer compiles
(`TOP_SERIAL_BUILD=1`, the default there; set it to 0 or 1 to choose).
`dv/known_failures.txt` lists the runs that fail today without failing their
target. Each entry names a build (V or F) and a run, then the failure, and it
forgives that run in that build alone, so a run that fails in both builds
needs an entry for each. A surviving mutant is listed as `mutant` and its row
id, and a whole make target as `target` and its name. `doc/test_plan.rst`
says which run covers each command, status and error path. Set `BUILD` to use another build folder.

| Target | What it does | Typical time | In CI |
| --- | --- | --- | --- |
| `make lint` | Verilator -Wall and slang on each build, and slang on each gate-level unit's file list alone (`lint-gate-lists`) | under a minute | yes |
| `make elab` | Yosys elaboration of each build, failing on latches, combinational loops, undriven or multiply driven nets, and any input port other than `clk` and `rst_n` that reaches an output port through logic alone (`syn/isk_port_paths.tcl`) | about two minutes | yes |
| `make test` | every unit test, the per-change top-level runs of both builds up to 256 bits (among them the E and M forms and ED_VERIFY), MODEXPs of 1 to 16 words with full-length exponents, and `ct-short`; `doc/test_plan.rst` lists the runs that moved to the long lists so that the test command fits two cores | see the measured results | yes |
| `make formal` | `formal-arb`, `formal-issue`, `formal-ring`, `formal-mmul` and the equivalence proofs of the surviving mutants among the rows that `make mutants` runs | about 5 minutes | yes |
| `make test-top-seeds SEEDS=...`, `make test-top-seeds-f SEEDS=...` | the random mix of build V, or the keyed random mix of build F, once on each seed given | about 2 to 4 minutes per seed | no |
| `make mutants` | the rows of `dv/mutants/per_change.txt` (30 of `dv/mutants/mutants.tsv`, two or three of each catching test) on a copy of the tree each, against the test that the row names; `MUTANT_SET=all` runs every row, as a release does | shares the pool with `make test` | yes, the per-change rows |
| `make test-top-long`, `make test-top-long-f` | the other 256-bit runs, the random mix, the curves wider than 256 bits, MODEXPs of 17 to 64 words, at 1,025 bits and of 2,048 and 4,096 bits with full-length exponents on each build, and the longer ordering, reload, MODEXP and keyed runs that left the per-change lists | hours, the longest run about 85 minutes | no |
| `make perf`, `make perf-widths` | cycles per verification and lane use, and lane use at every width | a whole-top compile and up to 15 minutes for `perf` | no |
| `make perf-rsa` | MODEXP cycles alone at 2,048 and 4,096 bits, lane use with eight 1,024-bit MODEXPs in flight, and the long product's steps per cycle and serial tail, on build F | a build F compile and about 35 minutes, set by the 4,096-bit part | no |
| `make ct`, `make ct-directed`, `make ct-report` | SIGN, ECDH and KEYGEN over 1,000 random keys per curve in shards, the directed sets of `dv/tests/cases/`, and the merge of the committed results | a few minutes per 256-bit shard of 10 keys | no |
| `make ct-rsa`, `make ct-rsa-directed`, `make ct-rsa-report` | build F's MODEXP over 100 random m, b and e at 1,024 and at 2,048 bits in shards, the directed exponents of `dv/tests/cases/ct_modexp.txt`, and the merge of the committed results | about 40 CPU seconds per 1,024-bit job and 150 per 2,048-bit job, so 4 CPU hours for the 100 at 2,048 bits | no |
| `make coverage` | line, branch, cover-point and microcode-word coverage | about two hours, most of it the two sequencer unit compiles | no |
| `make formal-seq` | the sequencer's issue order and bounded grant by induction, with free job contexts | about 12 minutes, a minute or so per proof task; one cover task fails | no |
| `make eqy-split` | eqy proofs that `isk_seq_job`, `isk_mmul_lctx` and `isk_mmul_lane` equal their RTL before they were split into sub-units, at the product's parameters in both builds and for the lane also at the layout's reduced size | about 12 minutes at `JOBS=3` beside other jobs | no |
| `make syn-lane`, `make synth` | one multiplier lane, and each whole build, synthesized and timed on ASAP7 | about 45 minutes, and about an hour per build | no |
| `make pnr UNIT=<unit>`, `make pnr-report` | the layout of `isk_dma` (part by part), `isk_ring`, `isk_seq` or `isk_mmul`, and its report; `PNR_SEQ_SLOTS=4` lays the sequencer out flat at four job slots | 1 to 2.5 hours per unit, and about 3.5 hours for the DMA's five parts in turn at `PNR_CORES=3` | no |
| `make test-gate`, `make test-gate-top` | the gate-level reset test of each unit's netlist in Icarus, and one top-level run with a unit's netlist in place of its RTL; `PNR_SEQ_SLOTS=4` tests the sequencer's four-slot netlist and `PNR_LANE_REDUCED=1` the lane of the multiplier's layout | 10 to 20 minutes per unit | no |

Each run-list target stops with an error when its list is empty.
`doc/signoff.rst` describes the options of `make ct`, `make ct-rsa`,
`make synth` and `make pnr`.

## Measured results

The targets are those of the specification. The last column is the `rtl/`
tree hash that the figure ran on. Release 1.1's tree is c3f46f03
(`git rev-parse HEAD:rtl`), release 1.0's is e3a6b531. Tree c3f46f03
differs from 8e372444 only in the ASAP7 branch of the RAM wrapper
`isk_ram_sp.v`, which gains the 96 x 32 shape of the reduced lane's layout.
Tree 8e372444 differs from a446b66a only in the value of the `VERSION`
register, and a446b66a from e6ced392 only in the same ASAP7 branch. Only
synthesis and the gate-level file lists compile that branch
(`ISK_ASAP7_MACROS`). No other register, result or cycle depends on any
of these changes, so the figures on e6ced392, a446b66a and 8e372444 hold
for this release. Build F's MODEXP takes 48 cycles more on later trees,
because each long load there clears its staging RAMs before it reports done. The figures on trees e3a6b531,
5ef7db69, fc9ba55c and 9ffe350b belong to release 1.0 and were not measured
again on the MODEXP RTL (see the known issues). Among them are the
1,000-key constant-time runs of SIGN, ECDH and KEYGEN (`make ct`), which
belong to release 1.0's tree. Build F's keyed operations share the lanes
and the sequencer with MODEXP in release 1.1, and `make ct-short` checks
them on the new tree.

| Figure | Value | Target | Make target | `rtl/` tree |
| --- | --- | --- | --- | --- |
| secp256k1 verify, 64 queued on one ring, amortized | 9,050 cycles | at most 11,250 | `make perf` | 301590f2 |
| P-256 verify, 64 queued on one ring, amortized | 9,504 cycles | at most 11,250 | `make perf` | 301590f2 |
| Lanes busy, secp256k1 / P-256 | 75.2% / 76.9% | at least 65% | `make perf` | 301590f2 |
| Lanes busy, 16 in flight, 192 bits (prime192v1) | 66.1% | at least 65% | `make perf-widths` | 301590f2 |
| Lanes busy, 224 bits (secp224r1) | 77.1% | at least 65% | `make perf-widths` | 301590f2 |
| Lanes busy, 256 bits (secp256k1) | 74.7% | at least 65% | `make perf-widths` | 301590f2 |
| Lanes busy, 320 bits (brainpoolP320r1) | 86.8% | at least 65% | `make perf-widths` | 301590f2 |
| Lanes busy, 384 bits (secp384r1) | 87.9% | at least 65% | `make perf-widths` | 301590f2 |
| Lanes busy, 512 bits (brainpoolP512r1) | 90.7% | at least 65% | `make perf-widths` | 301590f2 |
| Lanes busy, 521 bits (secp521r1) | 91.0% (109,554 cycles per verification); 91.2% (109,294) on 8e372444 | at least 65% | `make perf-widths` | 301590f2 |
| MODEXP alone, 2,048-bit m and e, build F, descriptor fetch to record | 1,419,617 cycles | at most 1,450,000 | `make perf-rsa` | 301590f2 |
| MODEXP alone, 4,096-bit m and e, same | 11,556,843 cycles | at most 11,800,000 | `make perf-rsa` | 301590f2 |
| Lanes busy, eight 1,024-bit MODEXPs with 1,024-bit e, two per lane | 92.1% | at least 85% | `make perf-rsa` | 301590f2 |
| Lone long product at 64 / 32 words: steps per cycle, and serial tail to the result / to the next product | 0.993 (2,048 steps in 2,063 cycles), 43 / 46 cycles; 0.987 (512 in 519), 27 / 30 cycles | none | `make perf-rsa` | 301590f2 |
| MODEXP constant time, build F, one job in flight, 1,024-bit m | 100 random m, b and e and 6 directed exponents: 362,073 cycles and micro-op hash 3128af6c for every one; exponents of 512, 520 and 600 bytes: equal compute cycles | 100 random, identical counts | `make ct-rsa`, `make ct-rsa-directed` | 8e372444 |
| MODEXP constant time, same, 2,048-bit m | 100 random m, b and e and 6 directed exponents: 1,419,569 cycles and hash 53796bf3 for every one; exponents of 512, 520 and 600 bytes: equal compute cycles | 100 random, identical counts | `make ct-rsa`, `make ct-rsa-directed` | 8e372444 |
| One lane fed continuously, 256 / 521 bits | 100.0% / 100.0% | none | `make test-mmul` | e3a6b531 |
| SIGN / ECDH / KEYGEN on P-256, one job in flight | 226,650 / 227,636 / 202,310 cycles, identical over 4 / 5 / 4 jobs | identical counts | `make ct-short` | a446b66a |
| SIGN, ECDH, KEYGEN: directed set and random keys per operation | every pair's directed set (19 to 24 cases); random keys per operation 600 on secp256k1, 600 on brainpoolP256r1 and on P-256 400 for SIGN, 400 for ECDH and 800 for KEYGEN, 10 on P-384 and brainpoolP384r1, none on P-521 and brainpoolP512r1; identical cycles and micro-op hash within each pair | 1,000 keys per curve, identical counts | `make ct`, `make ct-directed` | e3a6b531 |
| Test command on 8 cores | 1,339 s on a clean clone with nothing beside it, peaking at 3.4 GB in one process; 1,745 s with `TOP_SERIAL_BUILD=1` and `make synth-f` beside it; every check passes (mutants 29 killed and 1 proved equivalent of the 30 per-change rows), `test-top` 1,546 s and `test-top-f` 455 s in the shared pool | at most 30 minutes | `.ci/run` | 301590f2 |
| Test command on 6 cores (`taskset -c 2-7`, so `nproc` gives 6), final tree | 2,134 s on a clean clone with the two-core run beside it; every check passes (mutants 29 killed and 1 proved equivalent of the 30 per-change rows) | none for 6 cores | `.ci/run` | c4dab0f6 |
| Test command on 6 cores (`taskset -c 2-7`, so `nproc` gives 6) | 2,065 s on a clean clone with the two-core run and `make perf-widths` beside it; every check passed but `key_errors.1`, which the define of the next tree fixes (mutants 29 killed and 1 proved equivalent of the 30 per-change rows) | none for 6 cores | `.ci/run` | e36ebc3d |
| Test command on 2 cores (`taskset -c 0,1`) | 5,211 s (87 minutes) on a clean clone, with `make pnr UNIT=isk_dma` on four of the other cores; every check passes (mutants 29 killed and 1 proved equivalent of the 30 per-change rows), `test-top` 3,091 s and `test-top-f` 1,039 s in the shared pool. Its peak memory was not measured. The first attempt, on tree e36ebc3d, took 5,876 s | at most 90 minutes | `.ci/run` | 301590f2 |
| ED_VERIFY on edwards25519, build V, 64 queued on one ring, amortized | 6,869 cycles | at most 11,250 | `make perf` | f475b92f |
| Lanes busy, 16 ED_VERIFYs in flight | 94.5% | at least 65% | `make perf` | f475b92f |
| `isk_sha` alone: a 65,535-byte message, one 128-byte block | 0.787 bytes per cycle, 162 cycles per block (80 rounds) | at least 0.6 bytes per cycle, at most two cycles per round | `make test-sha` | e36ebc3d |
| `isk_sha` alone, worst setup slack at 450 MHz, slow corner, after floorplan | +619 ps (27,672 cells), on a control path from the done bus into the round registers' load enable | 0 ps or more | `make syn-sha` | e36ebc3d |
| Long runs, build F | 72 of 72 runs pass | all pass | `make test-top-long-f` | e3a6b531 |
| MODEXP long runs, both builds | `modexp_long_rings.1` (sixteen 4,096-bit MODEXPs on four long rings, `LONG_USED` at most 4, 560 and 579 batches of 8 verifies completing beside them, the slowest in 135,956 cycles), `modexp_long_verify.1` (four 4,096-bit MODEXPs beside 141 and 145 batches of verifies) and full-length `modexp_sizes.1.1` (17 to 32 words) and `modexp_sizes.1.2` (33 to 48 words) pass in both; in build F `modexp_sizes.1.1`, `.1.2`, `modexp_mix.1`, `modexp_limit.1`, `modexp_abort.1` and `modexp_reset.1` of the extra list pass; in build V `random.1`, `random.2` and `random.3`, whose mix draws MODEXP, pass | all pass | `make test-top-long`, `make test-top-long-f` | e6ced392 |
| Long runs, build V, the 31 that `make test-top-long` adds | 31 of 31 runs pass | all pass | `make test-top-long` | e3a6b531 |
| Random mix on fresh seeds, 20 per build | 40 of 40 pass (seeds 4001 to 4020 and 5001 to 5020) | all pass | `make test-top-seeds`, `make test-top-seeds-f` | e3a6b531 |
| Keyed commands on a composite n | `keyed_composite.1` passes | passes | `make test-top-f` | e3a6b531 |
| Line / branch coverage of `rtl/` | 99.6% / 99.0% (5,022 of 5,041 / 2,535 of 2,561) | at least 90% | `make coverage` | 8e372444 |
| Cover points / reachable microcode words hit | 89 of 89, the 31 long-mode points among them / 2,822 of 2,823 | all, or listed with a reason | `make coverage` | 8e372444 |
| Proofs | `formal-arb`, `formal-issue` (the issue port's bounded grant at 16 jobs, unbounded), `formal-ring`, `formal-mmul` with its long task, and the mutant equivalence proofs pass | all pass | `make formal` | a446b66a |
| Sequencer issue order and bounded grant with free job contexts, long targets included | `prove_mul`, `prove_alu` and `prove_aux` pass by k-induction at depth 2 in 62, 55 and 74 s | all pass | `make formal-seq` | 8e372444 |
| Long product proof, one LMUL at N = 9 and 8-bit words, and its Verilator run | `long` passes at depth 248 for one m and B and the 256 values of A's low word; `long_sim` passes 2,000 random LMULs; the other ten tasks pass on the same tree | all pass | `make formal-mmul` | e6ced392 |
| Mutants | 92 rows, M89 to M98 on the lines MODEXP added or changed among them: 77 killed, 13 proved equivalent, 2 waived | none survives, at most 2 waived | `make mutants` | c3f46f03 |
| Lane with long mode, worst setup slack, slow corner, 450 MHz, after floorplan | +566.9 ps (509,530 cells, 73,639 um2, four 64 x 256 macros) | 0 ps or more | `make syn-lane` | a446b66a |
| Cells and area that long mode adds to a lane, as synthesized | 215,632 cells, 32,977 um2 (6,070 um2 of it macros), 25,306 flops | none | `make syn-lane` on trees e3a6b531 and a446b66a | a446b66a |
| Build V worst setup slack, slow corner, 450 MHz, after floorplan | +357 ps, total negative slack 0 ps | 0 ps or more | `make synth` | 301590f2 |
| Build F worst setup slack, same | +337 ps, total negative slack 0 ps | 0 ps or more | `make synth` | 301590f2 |
| Build V / F size after floorplan | 2,945,176 / 3,023,610 cells, 448,783 / 461,946 um2 | none | `make synth` | 301590f2 |
| Build V worst setup slack, slow corner, 450 MHz, as synthesized / after floorplan | +316 ps / +316 ps, total negative slack 0 ps | 0 ps or more | `make synth` with `SYNTH_TIMING_STAGE=1_synth`, and `make synth` | a446b66a |
| Build F worst setup slack, same | +318 ps / +318 ps, total negative slack 0 ps | 0 ps or more | `make synth` with `SYNTH_TIMING_STAGE=1_synth`, and `make synth` | a446b66a |
| Build V / F size as synthesized | 2,904,746 / 2,981,447 cells, 444,588 / 457,648 um2 | none | `make synth` | a446b66a |
| `isk_dma` routed part by part, setup / hold slack at WC: read engine / write engine / decoder / long load / long store | +573.6 ps / +588.6 ps / +1,289.0 ps / +726.0 ps / +679.5 ps; +70.3 ps / +45.4 ps / +6.9 ps / +93.5 ps / +86.5 ps; no DRC violation in any | 0 ps or more, no violation | `make pnr UNIT=isk_dma` | 301590f2 |
| `isk_ring` routed at 4 rings of 8 slots, setup / hold slack at WC | +544.8 ps / +69.9 ps, no DRC violation | 0 ps or more, no violation | `make pnr UNIT=isk_ring` | 301590f2 |
| `isk_mmul` routed as one 16-bit lane, same | +320.0 ps / +57.1 ps, no DRC violation | 0 ps or more, no violation | `make pnr` | e3a6b531 |
| `isk_mmul` as one 8-bit lane with long mode (48,680 cells, two 256 x 32 macros), setup slack at WC / hold slack after global routing | +236.2 ps / +22.4 ps with estimated parasitics, no overflow; detailed routing killed twice by the out-of-memory killer, so no DRC count and no routed result | 0 ps or more, routed with no violation | `make pnr UNIT=isk_mmul PNR_CORES=3` | c3f46f03 |
| `isk_seq` routed flat at 4 job slots, setup / hold slack at WC | +417.5 ps / +71.6 ps, no DRC violation | 0 ps or more, no violation | `make pnr UNIT=isk_seq PNR_SEQ_SLOTS=4` | e3a6b531 |
| `isk_seq` at 16 slots, hardened job blocks: block routed / top level after the clock-tree stage, setup slack at WC | +30.9 ps / -58.0 ps, no hold violation; the top level's global routing fails on congestion | 0 ps or more, routed | `make pnr UNIT=isk_seq` | 9ffe350b |
| Netlists from X through reset | `isk_dma`, `isk_ring` and the flat `isk_seq` synthesized: all pass, 1,717, 1,363 and 4,528 reset register bits known; the lane at full size synthesized, the reduced lane and `isk_seq` at four slots routed: all passed on e3a6b531 | all pass | `make test-gate` | 301590f2, e3a6b531 |
| `verify.1.0` with a unit's netlist in the top level | `isk_dma`, `isk_ring` and the flat `isk_seq` pass with the 35 jobs and the cycles of the RTL run | all pass | `make test-gate-top` | 301590f2 |
| Flat sequencer netlist against its RTL, 4,000 cycles of traffic with MODEXPs | 493,235 known output bits match, 4,528 reset bits known; 2,977 MUL micro-ops (1,536 long), 1,796 ALU and 1,794 AUX taken; 40 of 46 MODEXPs done | all match | `make test-gate-isk_seq` | 301590f2 |
| Routed four-slot sequencer against its RTL, 16,000 cycles of traffic | 981,746 known output bits match, 875 reset bits known; 4,136 MUL, 5,462 ALU and 3,625 AUX micro-ops taken | all match | `make test-gate-isk_seq PNR_SEQ_SLOTS=4` | e3a6b531 |
| Ring netlist against its RTL with long-mode traffic | 411,124 known output bits over 500 cycles with two long rings and the long-slot limit reached, 1,363 reset bits known; all match | all match | `make test-gate-isk_ring` | 301590f2 |
| Four-slot sequencer as synthesized against its RTL with long-mode traffic | 1,075,534 known output bits over 16,000 cycles with 1,650 long micro-ops; all match, every reset bit known | all match | `make test-gate-isk_seq PNR_SEQ_SLOTS=4` | 8e372444 |
| DMA netlist with the long load and store engines against its RTL, 800 cycles of descriptor fetches, completions, short loads, element stores, one long load and three long stores with late write responses | synthesized, 107,046 cells: 1,717 reset register bits known after reset, 762,538 known output bits match; 6 long store bursts, writes outstanding up to the limit of 4 for 85 cycles, SLVERR reported on one element store and one long store | all match | `make test-gate-isk_dma` | 301590f2 |
| Reduced multiplier lane (8-bit words in four-word chunks, four-word operands) against its model | 14,004 checks pass | all pass | `make test-mmul` | c3f46f03 |
| Reduced lane's synthesized netlist with long mode against its RTL, 4,000 cycles | 357,507 known output bits match, 367 reset bits known; 521 products and 52 long micro-ops, whose 12 LMULs, 12 moved-out values and 16 flag results match the testbench's model | all match | `make test-gate-isk_mmul_lane PNR_LANE_REDUCED=1` | c3f46f03 |

`doc/signoff.rst` gives the fast corner, power, area, run times and memory of
each layout, the per-unit timing of the whole builds, the constant-time
shards and the gate-level results.

## Known issues

None of these is a hang, and the only status that differs from the specification is that of the operations not yet built in build F. Each names its kind.

| Issue | Kind | Figure or reason |
| --- | --- | --- |
| The 521-bit figures of `make perf-widths` moved from release 1.1's 109,294 cycles per verification and 91.2% lane use to 109,554 and 91.0% on tree e36ebc3d, while every other width and `make perf` kept their figures. Both trees run the same 241,764 products, and bus traces show the operands at other host addresses. The testbench draws its poll intervals and its operand offsets from one random stream, and CTX_LOAD ends 48 cycles later on e36ebc3d, which would move the layout; this was not confirmed. Tree 301590f2 gives the figures of e36ebc3d. | missed target | every release 1.1 figure was to stay unchanged; lane use is still above 65% |
| Build F's EdDSA and XDH operations are not built. ED_SIGN, ED_KEYGEN, XDH and XDH_KEYGEN complete with BAD_OPCODE in both builds, key slots have no type or curve tag, and CTX_LOAD computes no curve tag. The key store still takes release 1.1's `s_key` message (a header with bits 63:12 reserved, then the key words), not the message with TYPE and the two tag words that `doc/interface.rst` and `sw/isk_regs.h` give. `isk_sha` (SHA-512 with the message polynomial hash) is built and passes `make test-sha` alone, and it is not yet connected to `isk_core`, `isk_seq` or `isk_dma`; the HASH micro-op has no sequencer decode. | feature not yet built | the specification of these operations is in `doc/interface.rst` |
| `em_form.1` fails in build F. ED_SIGN, ED_KEYGEN, XDH and XDH_KEYGEN complete with BAD_OPCODE there, where the model expects FORM (12 jobs) or CTX_INVALID (4 jobs). `dv/known_failures.txt` lists it for build F alone, so `test-top-f` and `test-top-long-f` report it as a known failure and pass, and any other failure of `em_form.1` in build F is reported as known too. | known failure | the run passes in build V, where a failure fails `test-top`; the four operations are not built in build F |
| The twist order 2p + 2 - h n of curve448 has 449 bits, one more than the word count of p holds, so the context keeps it less 2^448. A true twist order is at least p + 1 - 2 sqrt(p), so a kept value below 2 sqrt(p) + 1 marks this case. Build F's XDH blinding will need the whole value. | limit | `doc/microcode.rst` gives the rule |
| The random Edwards and Montgomery curves of `dv/tests/cases/curves_em.txt` go up to 256 bits, beside curve448. PARI/GP found no 384-bit curve of the required order in 20 minutes per form, and no 521-bit search was finished. | verification gap | rerun `dv/tests/gen_curves.sh` on an idle machine |
| No bound checker states an invariant of the Edwards or ladder routines themselves. Every product and ALU result of every routine is compared with the reference model's arithmetic by the core checker, so every field result is below its modulus and equal to the model's, and the results of each job are compared with the OpenSSL model. | verification gap | the microcode checks of `make test-ucode` cover the routines' values |
| CTX_LOAD of an E context costs about 4,800 products, most of them the one-bit-window inversions of its four table batches, and HASSE in `isk_pre` takes up to about 6,500 cycles by shift and add. | performance | only context loads; no target applies |
| `make pnr UNIT=isk_mmul` of the reduced lane with long mode did not run a third time, because the router needs about 16 GB free and the machine ran the integration builds beside it. | unmeasured check | see the row of the lane's layout above |
| The lane has no routed layout with long mode. The reduced lane of `make pnr UNIT=isk_mmul` now has 8-bit words in four-word chunks, which build long mode with each store half on a `fakeram7_256x32` macro. On tree c3f46f03 it reached global routing with no overflow. Detailed routing was killed by the out-of-memory killer at 8.7 GB and again at 13.4 GB beside other jobs, and a third run was stopped at 14.4 GB in the router's second pass (80% of the design, 6,021 violations open) when the shared machine ran out of memory. The DRC count, unrouted nets and extracted timing are unmeasured. This was the second attempt at this target. | missed target | best +236.2 ps setup (WC) and +22.4 ps hold after global routing with estimated parasitics; the router needs about 16 GB free; `make syn-lane` gives the full lane +566.9 ps after floorplan |
| The routed figures of the reduced lane without long mode (16-bit words in one-word chunks) belong to tree e3a6b531, and `syn/pnr/config.mk` now lays out the lane with long mode instead. On tree 8e372444 the lane without long mode reached global routing at +173.0 ps setup (WC) and +22.3 ps hold (BC) with estimated parasitics, and detailed routing ran out of memory at 7.2 GB beside other jobs. | unmeasured check | `make pnr UNIT=isk_mmul` |
| Of the MODEXP long runs, full-length `modexp_sizes.1.3` (49 to 64 words) has not run to completion in either build, and the elliptic-curve long runs were not run again on the MODEXP RTL. | unmeasured check | `.1.3` takes about three CPU hours per build |
| A long product takes 549 cycles at 32 words and 2,109 at 64 in a chain of squarings, 12 and 20 cycles more than the design's budget: the fetch of B's next row costs one step cycle in every fourth iteration, and the serial tail is 5 cycles over. | performance limit | the MODEXP cycle targets are still met (`make perf-rsa`) |
| The long task of `make formal-mmul` proves one LMUL at N = 9 words and 8-bit words for one m, one B and the 256 values of A's low word, on long context 0 with fixed store values. Its Verilator run (`long_sim`) checks the same assertions on 2,000 random LMULs at N = 9. Other N, the whole-store binding, LMUL's `ONE` flag, a refused register read, a second long product or short products beside it, and LDBL, LRMOD, LCOPY, LCMP and LMVO are in neither, and LBIND and LMVI run only as the product's setup. LRMOD's seed of 2^(64 (N - 1)) and its 64 doublings are written for 64-bit words, so at the proof's 8-bit words it would not give R mod m. | limit of the method | with 12 free bits of A the task took 467 s, past its 420 s (`doc/test_plan.rst`) |
| The long contexts keep the rows of m in flops (16 rows for long context 0, 4 for long context 1, per lane), and each half of a long store is mapped onto two 64-row macros. | area | about 5 kbit of flops per lane beyond the design's budget |
| `isk_scal.v` (794 lines, 686 without blank and comment lines) and `isk_ring.v` (850, 701) are past the guide of about 600 lines of logic. `isk_core.v` (1,042) is past it in port wiring alone, and `isk_mmul_lctx.v` (696) holds 594 lines of logic. | style | `make eqy-split` and `make eqy-split-dma` prove the splits of the job context, the lane, the long context and the DMA against their previous RTL |
| The micro-op hash of `make ct-rsa` records an LMUL whose source is a table entry with a marker instead of the entry, because the entry comes from the secret exponent's digit. | verification gap | the cycle counts cover the timing; `make test-ucode` checks the table index against the microcode |
| `make elab` never compiles the RAM wrapper's ASAP7 branch (`ISK_ASAP7_MACROS`), and `make lint` elaborates it only in the units of the gate-level lists (`lint-gate-lists`), so the RAM shapes of `isk_opm`, `isk_ctx_store`, `isk_key` and `isk_scal_store` are compiled only by synthesis and, for the key RAM, `make test-key-macros`. | verification gap | `make synth` elaborates it for both builds |
| The joined floorplans of `make synth` peak at 13.7 GB (V) and 14.1 GB (F) resident on tree 301590f2, and each flow run may take 19,000,000 KiB of virtual memory (`SYNTH_MEMORY_KB`), so `make synth` needs a machine with about 20 GB free. | tool limit | set `SYNTH_MEMORY_KB` to what the machine has |
| `make test-gate` last ran on the lanes and the four-slot sequencer on earlier trees. The long-mode run of `make test-gate-isk_mmul_lane` on the full lane did not finish (its RTL half reached cycle 2,651 of 4,000 with its 52 long micro-ops matching the testbench's model), so only the reduced lane's netlist has a gate-level result with long mode. In that netlist `a3_long_reg` and `a4_long_reg` of `isk_mmul_array` leave no flop or wire of their name, so the reset check does not cover them. The reset check places each flop in its RTL module. It finds no flop of their own name for 12 reset registers of the DMA (among them `aw_sent_reg` of `isk_dma_lwr`), `cpl_turn_reg` and `start_turn_reg` of the ring, and four of the sequencer, so it does not check those by name. Synthesis merged at least one of them with another reset flop (`run_reg` of `isk_dma_decode` with `rready_reg` of `isk_dma_rd`). The staging clear that `zeroize` starts is not in the DMA's build V netlist, so the DMA's gate-level test does not reach it. | unmeasured check | each outside the test command; the ring and sequencer gate runs pass with long-mode traffic |
| `make pnr UNIT=isk_seq` at the full 16 slots has no routed result. The hardened job block routes and meets, but the top level's global routing fails on congestion, mostly on M6 and M7 above the blocks. The sequencer is routed flat at four slots (`PNR_SEQ_SLOTS=4`), which the specification allows past 40,000 cells. | missed target | best -58.0 ps setup at WC after the clock-tree stage at 16 slots; +417.5 ps routed at 4 slots (`doc/signoff.rst`) |
| `make ct` on release 1.0's tree has run these numbers of the 1,000 random keys per operation: 600 on secp256k1, 600 on brainpoolP256r1 and on P-256 400 for SIGN, 400 for ECDH and 800 for KEYGEN, 10 on P-384 and brainpoolP384r1 and none on P-521 and brainpoolP512r1, so `make ct-report` fails. Every pair's directed set passes, and within each pair every job took the same cycles and micro-op hash. The shards ran at nice 19 on the cores that other work left idle. | missed target | 3,800 keys are missing on the 256-bit curves, about 7 core-hours at 28,600 cycles per CPU second, and about 136 core-hours more for 1,000 keys on the wider curves (`doc/signoff.rst`) |
| The ring and the lane are routed only at reduced sizes. | limit of the method | the specification allows reduced sizes past 40,000 cells |
| No whole build is placed, so the timing margin left for placement and wires is not measured. | unmeasured check | +316 ps (V) and +318 ps (F) with ideal clocks and no wires, on tree a446b66a |
| `isk_seq` synthesized alone with every input at 60% of the period misses. | probe beyond the budget | -136.5 ps from `s_start_slot`; nothing fails at the 20% of `constraint.sdc` |
| `make test-gate-top` has not run on the lane. | unmeasured check | its four lanes are about 1.2 million cells in the top level; `make test-gate` passes on the lane's netlists at both sizes |
| `make formal-seq` fails its `cover_aux` task. With the proof's assumption that an AUX unit's ready falls only after it takes a micro-op, no AUX micro-op is ever held, so that cover point is unreachable. Its three proofs pass. It stays outside `make formal`. | unreachable cover | `make formal-issue` proves the bounded grant in `make formal` |
| M57 and M86 survive and are waived. | waiver | at most two are allowed; reasons in `dv/mutants/waivers.txt` |
| One reachable microcode word is fetched by no run: VERIFY's SIG_INVALID for an r from p - 2n to below p - n. | coverage exclusion | reasons in `dv/cov/rom_misses.txt` |
| `make coverage` is not in the test command. | unmeasured in CI | its builds and runs take about two hours |
| The random mix, `keyed.1.1`, `keyed.1.2` and the other extra runs are not in the test command, and each top-level run has a 2,400 s wall-clock limit. | test scheduling | they run in `make test-top-long`; a heavily loaded machine can exceed the limit |
| SIGN on a context whose n is not prime gives no valid signature, because k is inverted by Fermat's little theorem. | limit of the specification | keyed commands are defined only on contexts whose n is prime; `doc/interface.rst` (Contexts whose n is not prime) gives what the engine returns on the others, and `keyed_composite.1` checks it |
| On curves with p > 2n, SIGN reduces x mod n bit by bit, and `make ct` has not run on such a curve. | unmeasured check | its micro-op trace is identical across nonces in the instruction-level model |
| The secret-register checker tracks only registers that a KLD wrote. | verification gap | copies of key-derived values, nonces and KEYGEN's key are covered by the check that a whole SCRUB of the slot precedes the completion |
| Build V's sequencer issues a SEL whose condition is an index or a flag (sources 1 and 2) with imm[8] as written, so CTX_LOAD's group-order record is not formed in build V. Only build F's programs read that record, and `doc/microarchitecture.rst` (Selects) states the rule. | limit of build V | the build V half of `make test-seq` runs only SELs with the pick in imm[8] |
| SIGN and ECDH draw no entropy before their operand reads complete, so an error on an operand read ends them before their first draw. At top level only an abort kills a keyed job that waits for entropy. | verification gap | `kill_entropy` shows both from the `s_rng` port's traffic, and `test-scal` checks killed RND and SCAL BLIND micro-ops at the unit |
| At the reduced lane's 8-bit words, long mode runs only in the gate-level test's four long jobs (12 long products), because the lane test of `make test-mmul` drives no long micro-op, and that testbench writes a long job's bit length into a field that an 8-bit word cannot hold, which the lane does not read. | verification gap | `make test-mmul-long` runs long mode at the lane's full size |
| The models of the RAM macros in `dv/macros` hold their output while the macro is disabled, where the platform gives no behaviour. Only the key store was run with a model that drives unknowns while disabled (`make test-key-macros` passes with it). | verification gap | the RTL's own RAM model also holds its output |
| When a job's failing read beat and failing write response are taken at the same edge, the engine's error record names the write, as `doc/interface.rst` says, but the register model would name the read. The tests do not make such a tie, because a job writes its result after its operand reads have returned. | verification gap | the model checks the error record of every failing job in `bus_error.1` and `errlog_kinds.1` |
| The DMA is routed only part by part. Whole (107,046 cells), and as its top level over its two long engines hardened as blocks, its detailed routing ran out of memory at about 20.6 GB, so the wiring of `isk_dma` that joins its five parts is timed only in the whole builds. | limit of the method | the specification allows unit by unit past 40,000 cells; `make synth` gives `u_dma` +587 ps in build F on tree 301590f2 |
| The coalescing model leaves unchecked an s_axil read at the edge after a write that was held behind a write response. | verification gap | reads at the edge after every other write are checked against the value before it (`coal_read_edges`) |
| An AUX unit takes at most one micro-op every three cycles. | performance limit | `make perf` shows no loss from it |
| The modulus table (32 x 576 bits) and the ALU result queue (10 x 576 bits) are flop banks. | area | `make synth` allows inferred arrays up to the size of the microcode ROM |
| A lane takes 6 cycles from MMUL to its first step at nw <= 4, and the ALU about 14.5 cycles from issue to done under load. | performance limit | every lane-use target is met, 192 bits with the thinnest margin |
| The ALU gathers all beats of an operand and computes at full width. | area | no target depends on it |
| A multiplier lane holds about 21,000 flops of operand and modulus buffers. | area | a shared operand pool would roughly halve it |
