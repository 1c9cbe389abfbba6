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

You need Verilator 5, Yosys with read_slang, slang, SymbiYosys with Yices,
Bitwuzla and Boolector, eqy, Icarus Verilog, Python 3 and OpenSSL 3 with its
headers (Debian's libssl-dev), and the OpenROAD flow in `$FLOW_HOME` for
synthesis and layout. The test command is:

    make lint elab test formal mutants  # test command

`make lint` runs Verilator -Wall and slang on each build, and `make elab`
elaborates each build in Yosys and rejects latches, combinational loops and
undriven or multiply driven nets. `make test` runs every unit test, the
per-change top-level runs of both builds and a short constant-time run on
P-256 (`ct-short`), `nproc` at a time, and prints the totals with the wall
and CPU seconds of each test. The per-change runs use curves up to 256 bits
and fixed seeds, and between them every command, every completion status,
both builds, an abort, a context reload under traffic and the bus errors
run. `doc/test_plan.rst` lists which run covers each of them.
`dv/known_failures.txt` lists any test or top-level run that fails today
without failing the run. `make formal` runs the SymbiYosys proofs and the
equivalence proofs of surviving mutants, and `make mutants` runs the table
of deliberate one-line faults in `dv/mutants/mutants.tsv`, each against the
one unit test or top-level run that catches it. `.ci/run` installs the
packages, checks the tools and runs the test command.

Named together, as in the test command, the phases share one pool of
`nproc` jobs (set `JOBS` to change it). The longest checks start first, and
each phase prints its own totals once the pool is done, so a failure in any
phase fails the command. A mutant row starts when the product has compiled
the simulator that its copy needs, or, where the product's test compiles its
own simulator, when that test has finished. Every Verilator model is compiled through
ccache, with the cache in `build/ccache`, so a mutant copy, which differs
from the product in one line, compiles only the files that its fault
changes. On a machine without the memory for several whole-top compiles at
once, `TOP_SERIAL_BUILD=1` runs them one at a time.

These targets run outside the test command:

| Target | What it runs |
| --- | --- |
| `make test-top-long` | the other 256-bit runs (`TOP_EXTRA_RUNS`, the random mix among them), the curves wider than 256 bits, and first `make test-top-long-f`, which does the same on `isk_top_f` with the other keyed curves and every build V test |
| `make ct` | SIGN, ECDH and KEYGEN over 1,000 keys and nonces per curve on a lean build F simulator, sharded, with two public jobs before every keyed job; `make ct-report` merges the committed results in `dv/ct/results` |
| `make perf`, `make perf-widths` | cycles per verification, and lane use at every width |
| `make coverage` | line, branch, cover-point and microcode-word coverage from instrumented simulators |
| `make formal-seq` | the sequencer's issue order and bounded grant by induction |
| `make syn-lane`, `make synth` | one multiplier lane, and each whole build, synthesized and timed on ASAP7 |
| `make pnr UNIT=...` | the layout of one unit (`isk_dma`, `isk_ring`, `isk_seq`, `isk_mmul`), or with `PNR_STOP=grt` its global route |
| `make test-gate` | the gate-level reset test of the synthesized or routed units in Icarus |
| `make test-gate-top` | one top-level run (`verify.1.0`) per unit with that unit's synthesized netlist in place of its RTL |

Each run-list target stops with an error when its list is empty.

`make ct` shares `CT_KEYS` keys among `CT_SHARDS` simulations per curve in
`CT_CURVES` and operation in `CT_OPS`, and `CT_SHARD=i` runs only share i,
for example

    make ct CT_CURVES=prime256v1 CT_OPS=sign CT_SHARDS=50 CT_SHARD=3

Each shard writes a line per job to
`dv/ct/results/<curve>.<operation>.<shard>.txt` under a header that names
the make command and the tree hash of `rtl/` (`git rev-parse HEAD:rtl`), so
a result holds exactly while the RTL is the same. `make ct-report` prints,
per curve and operation, the keys run, the RTL and the cycle figure, and
fails on a missing shard, a differing cycle count or micro-op hash, results
from another `rtl/`, or a line it cannot parse.

`make synth` synthesizes one lane, then each build around the four lanes as
black boxes, joins the netlists, floorplans them and times the result by
unit. It fails on a latch or combinational loop in the synthesis logs and on
any figure missing from its report, and lists the worst failing paths of
each unit with their logic depth in
`build/syn_top_<build>/reports/asap7/isk_top_<build>/base/isk_timing.txt`.
`SYNTH_TIMING_STAGE=1_synth` times the joined netlist as synthesized instead
of after the floorplan's timing repair.

`make pnr UNIT=<unit>` runs the OpenROAD flow on one unit from
`syn/pnr/config.mk` and `syn/pnr/constraint.sdc` at 2,222 ps. Input delays
are at most 20% and at least 10% of the period, output delays at most 20%
and at least 2%, with a BUFx2 driver and a 2 fF load, and the reset is
timed from the clock tree on. `make pnr-report` prints setup and hold slack
and total negative slack at the slow (WC) and fast (BC) corners, power,
cells, area, utilization, routing DRC count and peak memory, and fails on a
missing report or a missed criterion. The cell count leaves out fill and
tap cells, which are reported apart. The sequencer is laid out with its job
context hardened as a block (`PNR_BLOCKS_isk_seq`). A job's issue request
leaves the block, is arbitrated in the sequencer and returns as the job's
grant in the same cycle, so the block is given a tighter share of that loop
than the default port budget: its request outputs are due at 60% of the
period, its grant arrives at 75%, and its port room inputs, which come from
sequencer registers, at 10%. `ISK_INPUT_SHARE` replaces the 20% maximum
input delay of a unit, for example to time the sequencer alone with later
inputs.

Unit synthesis keeps every synchronous reset as the last gate in front of
its flop. Arrays are read as registers (`--no-implicit-memories`), so the
reset of each word is inferred as a synchronous reset, and
`syn/pnr/cells_sync_reset.v` maps each synchronous reset or set to a library
AND2 or OR2 that ABC cannot merge with the flop's hold logic. Without this,
ABC may build the reset into a gate that also reads the flop's own output,
and a netlist started from X then keeps that flop at X through reset in
simulation, although its logic is correct.

The DMA is laid out whole, and the sequencer as its top level with the
sixteen jobs placed as copies of one hardened block. The ring and the
multiplier are past 40,000 cells, so `make pnr` lays them out at reduced sizes, set in
`syn/pnr/config.mk`:

| Unit | Laid out as | Full size |
| --- | --- | --- |
| `isk_ring` | `RINGS=4`, `SLOTS=8` (about 35,500 cells as synthesized) | 8 rings of 16 slots, about 74,600 cells |
| `isk_mmul` | one `isk_mmul_lane` with `WORD_W=16`, `CHUNK_WORDS=1`, `MAX_WORDS=4` (about 30,400 cells) | four lanes of 64-bit words, `CHUNK_WORDS=4`, `MAX_WORDS=9`, about 294,000 cells each |

The ring's descriptor buffer and per-slot state outweigh its rings (two
rings of 16 slots still synthesize to about 64,200 cells), so its slots are
halved and then its rings. A lane of 64-bit words in 64-bit chunks with
four-word operands still synthesizes to about 137,000 cells, and one of
32-bit words to about 51,000 at three words, so the reduced lane multiplies
16 by 16 bits per step. The reduced layouts go to
`build/pnr_<unit>_reduced`, and `make pnr-synth` still synthesizes the full
sizes for the gate-level test.

`PNR_STOP=grt` stops the flow after global routing (`5_1_grt`), and then
`make pnr-report PNR_STOP=grt` times that stage with parasitics estimated
from the global route. It also lists each stage's time and peak memory. A
hardened block is then taken to global routing too, and its abstract is
made from that stage. Such a run is no release result, because nothing is
detail-routed. `PNR_CORES` sets the flow's threads and `PNR_MEMORY_KB` the
memory limit of every run.

`make test-gate` simulates each unit's routed netlist, or its synthesized
netlist where none is routed, in Icarus with the ASAP7 cell models from X
through reset. A unit with neither is first synthesized by `make pnr-synth
UNIT=<unit>`, and the sequencer is tested on its flat netlist. After reset
every valid must be low, every ready known and every register with a reset
value known, and the outputs must match the RTL's run of the same testbench
cycle for cycle wherever the RTL's value is known.

`make test-gate-top` builds the build V top-level testbench with one unit's
synthesized netlist (`isk_dma`, `isk_ring` or the flat `isk_seq`) in place of
its RTL and runs `verify.1.0` on it, after the same run on the RTL. Yosys
gives each cell its liberty function and flattens the netlist into plain
Verilog for Verilator. The target checks that the netlist's ports match the
RTL's and that the top instances the unit at the parameters it was
synthesized with, leaves out the checkers bound inside the swapped unit, and
requires the netlist run to pass against the reference model with the same
jobs in the same cycles as the RTL run.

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
  parameters, builds a 16-point table of G and records whether the group
  order is certainly n. Points of any order are taken, and ECDH checks the
  peer's order on curves with a cofactor.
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

The figures below were measured on this revision's RTL, except where a
section names the previous RTL. The sequencer's files were split and
its count rebuilt as a tree with the same function, which Yosys's `equiv`
passes proved against the previous RTL module by module in both builds
(`equiv_simple` and `equiv_induct` at depth 2, with the job, the microcode
ROM and the entry table as black boxes in the sequencer's proof). Those
proof scripts compare with the previous revision and are not kept.

| Figure | Value | Target | Measured by |
| --- | --- | --- | --- |
| secp256k1 verify, 64 queued on one ring, amortized | 9,042 cycles | at most 11,250 | `make perf` |
| P-256 verify, 64 queued on one ring, amortized | 9,485 cycles | at most 11,250 | `make perf` |
| Multiplier lanes busy, secp256k1 / P-256 | 75.2% / 77.0% | at least 65% | `make perf` |
| Multiplier lanes busy, 16 in flight, 192 bits (prime192v1) | 66.3% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 224 bits (secp224r1) | 76.9% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 256 bits (secp256k1) | 74.9% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 320 bits (brainpoolP320r1) | 87.0% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 384 bits (secp384r1) | 88.2% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 512 bits (brainpoolP512r1) | 90.9% | at least 65% | `make perf-widths` |
| Multiplier lanes busy, 521 bits (secp521r1) | 91.1% | at least 65% | `make perf-widths` |
| One lane fed continuously, 256 / 521 bits | 100.0% / 100.0% busy | none | `make test-mmul` |
| SIGN on P-256, one job in flight, 4 jobs | 226,581 cycles each | identical counts | `make ct-short` |
| KEYGEN on P-256, one job in flight, 4 jobs | 202,242 cycles each | identical counts | `make ct-short` |
| ECDH on P-256, one job in flight, 5 jobs | 227,733 cycles each | identical counts | `make ct-short` |
| Multiplier lane worst setup slack, ASAP7 slow corner, 450 MHz, after floorplan | +502.8 ps | 0 ps or more | `make syn-lane` |
| Multiplier lane size after synthesis | 293,898 cells, 40,662 um2 | none | `make syn-lane` |
| Build V worst setup slack, ASAP7 slow corner, 450 MHz, as synthesized | +414 ps | 0 ps or more | `make synth SYNTH_TIMING_STAGE=1_synth` |
| Build V worst setup slack, same corner, after floorplan | +414 ps | 0 ps or more | `make synth` |
| Build V total negative slack, both stages | 0 ps | 0 ps | `make synth` |
| Build V size as synthesized | 1,942,004 cells, 299,176 um2, 249,318 flops | none | `make synth` |
| Build F worst setup slack, ASAP7 slow corner, 450 MHz, as synthesized | +380 ps | 0 ps or more | `make synth SYNTH_TIMING_STAGE=1_synth` |
| Build F worst setup slack, same corner, after floorplan | +380 ps | 0 ps or more | `make synth` |
| Build F total negative slack, both stages | 0 ps | 0 ps | `make synth` |
| Build F size as synthesized | 2,022,225 cells, 312,296 um2, 256,437 flops | none | `make synth` |
| Test command on this 8-core machine | 15.4 minutes (925 s) | at most 30 minutes | `.ci/run` |

`make perf-widths` loads each curve and runs 32 verifications with 16 in
flight on one ring, and every result is checked against the reference
model. At 192 bits the 32 verifications took 6,233 cycles each, at 521 bits
109,377. The 192-bit figure is the thinnest margin, because the ALU's
issue-to-done latency limits the rate there. `make ct-short` runs five jobs
per operation and counts cycles from a job's first to its last issued
micro-op. In SIGN and KEYGEN the fifth job forces a redraw and is reported
apart (226,912 and 202,573 cycles). Its AXI slave answers reads
and write responses oldest first. SIGN and KEYGEN take 390 cycles more than
on the previous revision, which changed the sequencer's issue ports, the
idle restarts and the microcode; which change adds them was not traced.

The lane figures are from synthesis and floorplan only (no placement, an
ideal clock and no wire load), so they are no sign-off result. The lane's
slack fell from the +1,036 ps of an earlier run because its ready and cache
logic changed since, and the worst path now runs from `s_uop_nw` through the
phase pick and the cache hit.

### Timing of the whole builds

`make synth` synthesized both builds, and each was timed at the slow corner
at 2,222 ps as synthesized (`SYNTH_TIMING_STAGE=1_synth`) and after the
floorplan's timing repair (the default). The joined netlist has no
placement, an ideal clock and no wire load, so these are no sign-off
results. The sequencer now
registers its issue decision: each issue port has an output register and a
skid entry, and jobs are granted from the ports' registered room, so no
unit's ready reaches a job scoreboard in the same cycle. With that change
build F as synthesized went from -334 ps (over 1,930 endpoints in the job
scoreboards) to +479 ps, and build V from -62 ps to +458 ps.

| Build | Stage | Worst slack | Total negative slack | Cells | Area (um2) | Flops |
| --- | --- | --- | --- | --- | --- | --- |
| V | as synthesized | +414 ps | 0 ps | 1,942,004 | 299,176 | 249,318 |
| V | after floorplan | +414 ps | 0 ps | 1,951,268 | 299,581 | 249,318 |
| F | as synthesized | +380 ps | 0 ps | 2,022,225 | 312,296 | 256,437 |
| F | after floorplan | +380 ps | 0 ps | 2,030,222 | 312,646 | 256,437 |

By unit, as synthesized, where a unit's slack is that of the paths ending in
its registers and macros and `top` holds the glue outside the units:

| Unit | Build V slack | Build F slack | Build F cells | Build F flops |
| --- | --- | --- | --- | --- |
| `u_regs` | +1,177 ps | +1,137 ps | 24,045 | 3,467 |
| `u_ring` | +620 ps | +620 ps | 73,830 | 11,692 |
| `u_dma` | +833 ps | +840 ps | 48,963 | 7,466 |
| `u_seq` | +414 ps | +380 ps | 155,696 | 10,572 |
| `u_ctx` | +741 ps | +693 ps | 225,592 | 25,308 |
| `u_pre` | +886 ps | +868 ps | 18,266 | 2,175 |
| `u_scal` | +866 ps | +675 ps | 99,322 | 9,990 |
| `u_mmul` (four lanes) | +686 ps | +687 ps | 1,175,859 | 160,064 |
| `u_alu` | +674 ps | +717 ps | 160,343 | 20,392 |
| `u_opm` | +891 ps | +873 ps | 31,271 | 4,019 |
| `g_key.u_key` | | +660 ps | 9,037 | 1,292 |
| `top` | +1,545 ps | +1,545 ps | 1 | 0 |

On the previous RTL, before the sequencer's split and completion count
tree, the same runs gave +458 ps (V) and +479 ps (F), with the sequencer
the worst unit of build V and 151,841 sequencer cells in build F. The
sequencer's worst slack in build F fell by 99 ps and stays positive, and
the worst paths of the two revisions were not compared.

The lane was synthesized once (about 15 minutes) and the rest of each build
around it in about 40 minutes, both builds at once beside simulations.

### Layout and gate-level test

`make pnr` routed the DMA whole and the ring and the multiplier lane at
their reduced sizes, each through detailed routing and the final report,
and `make pnr-report` timed each with extracted parasitics at both corners.
Every net is routed, the router reports no DRC violation, and no setup or
hold slack is negative:

| Unit | Laid out as | Corner | Setup slack | Hold slack | Total negative slack | Power |
| --- | --- | --- | --- | --- | --- | --- |
| `isk_dma` | whole | WC (slow) | +568.2 ps | +58.7 ps | 0 ps | 11.17 mW |
| | | BC (fast) | +924.9 ps | +27.6 ps | 0 ps | 17.82 mW |
| `isk_ring` | `RINGS=4`, `SLOTS=8` | WC (slow) | +655.4 ps | +66.5 ps | 0 ps | 8.13 mW |
| | | BC (fast) | +1,294.9 ps | +51.5 ps | 0 ps | 13.00 mW |
| `isk_mmul` | one lane, `WORD_W=16`, `CHUNK_WORDS=1`, `MAX_WORDS=4` | WC (slow) | +320.0 ps | +57.1 ps | 0 ps | 10.35 mW |
| | | BC (fast) | +1,069.2 ps | +25.6 ps | 0 ps | 16.59 mW |

| Unit | Cells | Fill and taps | Cell area | Core area | Utilization | Signal nets | Run time | Peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `isk_dma` | 109,486 with fill and taps | | 6,790 um2 | 13,192 um2 | 51.5% | 48,772 | 2 h 10 min | 14.3 GiB |
| `isk_ring` | 35,448 | 47,101 | 5,123 um2 | 9,739 um2 | 52.6% | 36,180 | 61 min | 11.0 GiB |
| `isk_mmul` | 29,411 | 40,580 | 4,419 um2 | 8,602 um2 | 51.4% | 29,340 | 58 min | 9.2 GiB |

Detailed routing took most of each run and all of its peak memory (98
minutes for the DMA, 32 for the ring and 45 for the lane, with `PNR_CORES=4`
and other runs beside them). The ring and the lane ran on this revision's
configuration. The DMA ran on an earlier one, from before unit synthesis
kept the synchronous reset as the last gate (below), so its netlist differs
from the one the current configuration gives in that mapping, and its cell
count includes the fill and tap cells that the report now lists apart. The
SDC takes 10% of the period as the input minimum delay, because a first
clock-tree attempt on the DMA with 2% could not repair hold against the
clock's insertion delay of about 300 ps. Wall-clock times were measured on
a loaded machine and vary from run to run.

The sequencer did not reach global routing in two attempts, so it has no
routed result. Its top level (49,130 cells as synthesized) places the
sixteen jobs as copies of one hardened `isk_seq_job` block. The block
itself was routed with no DRC violation (6,647 cells, 812 um2 at 54%
utilization, 16 minutes of detailed routing). Against its tightened port
budgets it misses the request outputs' 60% by 56.7 ps, and its own
register-to-register paths meet. The issue loop from a job's request through
the arbiters to every job's grant fails at the top level:

| Attempt | Job block timing model at WC | Top level after floorplan | Top level in the clock-tree stage |
| --- | --- | --- | --- |
| default port budgets | request out after about 1,120 ps, grant setup 532 ps | +72.4 ps | -530.6 ps, -285.6 ps when the repair was stopped |
| tightened budgets (`constraint.sdc`) | request out after about 940 ps, grant setup 431 ps | +483.0 ps | -442.4 ps, -228.2 ps after 300 repair iterations, -239.1 ps after hold repair |

In the second attempt 359 endpoints failed setup with placement
parasitics, all at the blocks' `grant` inputs. The worst path starts at a
sequencer register of the AUX port (`aux_unit_ok`), crosses the die through
a buffer tree to all sixteen blocks' `aux_ready` (590 ps), runs through the
block to `request_aux` (670 ps), is arbitrated in the sequencer with its
buffers (600 ps) and ends at a grant input (433 ps of setup and 127 ps of
the block's clock tree). In two runs of that stage the repair stopped
improving at -228.2 ps after about 270 iterations and ran on for over 20
minutes, so `syn/pnr/repair_cap.tcl` now caps it at 300 iterations. Hold
repair then found 3,843 endpoints at the block inputs, inserted 6,003
buffers and left -345.5 ps at a `kill` input, because the sequencer's clock
reaches a block's registers through the top level's tree and the block's
own, later than the 10% minimum input delay assumes. Detailed placement
could not place 13 of those buffers, and the clock-tree stage stopped with
an error (DPL-0036). The second attempt's top level took 6 minutes of
synthesis, 5 of floorplan, 16 of placement and 13 of clock tree with the
capped repair, in 1.6 GB at most.

`make test-gate` ran on the synthesized netlists of all four units, each
made by `make pnr-synth UNIT=<unit>` with the synchronous reset kept as the
last gate, on the RTL before the sequencer's files were split (below).
`make test-gate-isk_dma` also passed on the routed netlist of the DMA
(1,351 bits of 116 reset registers known after reset, and 375,156 known RTL
output bits over 400 cycles match). The sequencer's flat netlist took 18
minutes to synthesize and the lane's 12.

| Unit | Cells | Result |
| --- | --- | --- |
| `isk_dma` | 50,239 | passes: all 17 checked outputs and 1,351 bits of 119 reset registers known after reset, and 375,156 known RTL output bits over 400 cycles match |
| `isk_ring` | 74,752 | passes: all 11 checked outputs and 1,417 bits of 54 reset registers known after reset, and 423,056 known RTL output bits over 500 cycles match |
| `isk_seq` (flat) | 137,821 | passes: all 9 checked outputs and 3,557 bits of 47 reset registers known after reset, and 6,425 known RTL output bits over 400 cycles match, with issue payloads compared only while their valid is asserted |
| `isk_mmul_lane` | 292,664 | passes: all 7 checked outputs and 134 bits of 38 reset registers known after reset, and 15,986 known RTL output bits over 120 cycles match |

The ring failed before its synthesis kept the reset as the last gate. Six
flops of `sts_comp`, `sts_fetch` and `sts_inflight` stayed X because ABC had
folded the reset into the hold logic, so that the flop's own output reached
its D input both true and inverted (an AND2 of Q and not Q, or an AOI22 of Q
and a NOR2 of Q). The sequencer's issue ports are compared on their payload
only in cycles where the port's valid is asserted (`--payload-under-valid`).
While a port is idle its payload is a pick of window fields that have no
reset, and the RTL's `?:` gives the common value of equal inputs under an X
select while the mapped gates give X (bit 2 of `m_mul_nw`, `m_alu_nw` and
`m_aux_nw` in 1,174 idle port cycles). Every valid and ready is compared in
every cycle. Few micro-ops issue in the sequencer's 400 cycles, so its
comparison covers far fewer bits than the other units'.

`make test-gate-top` passed with each of three synthesized netlists in the
top level, on the same netlists as `make test-gate` (the sequencer's from
the RTL before its split, which the equivalence proofs below cover). The RTL
run of `verify.1.0` checked 35 jobs in 430,500 cycles, and each netlist run
checked the same jobs in the same cycles with no error from the reference
model's 198,761 compared results:

| Unit in the top level | Cells | Flops | Compile | Run | Result |
| --- | --- | --- | --- | --- | --- |
| `isk_dma` | 50,239 | 7,448 | 749 s, 1.5 GB | 82 s | passes |
| `isk_ring` | 74,752 | 11,689 | 796 s, 1.7 GB | 72 s | passes |
| `isk_seq` (flat) | 137,821 | 9,753 | 429 s, 3.3 GB | 64 s | passes |

The checkers bound inside the swapped unit do not run in these builds, and
Verilator's two-state simulation cannot show unknowns, which `make
test-gate` checks. The lane was not run this way.

### Constant time

`make ct` ran shard 0 of every curve and operation of the constant-time
target on this revision's RTL (`rtl/` tree 5ef7db69), 10 keys each. The
other shards below ran on the previous RTL (tree fc9ba55c), before the
entropy feed's reset and the sequencer's split, and gave the same cycles
and micro-op hashes as shard 0 does on both:

| Curve | Operation | Keys of 1,000 | Shards of 100 (previous RTL) | Cycles | Micro-op hash |
| --- | --- | --- | --- | --- | --- |
| P-256 (prime256v1) | SIGN | 50 | 0 (1 to 4) | 226,581 | b9ad1d28 |
| P-256 (prime256v1) | ECDH | 50 | 0 (1 to 4) | 227,733 | 8b331bc8 |
| P-256 (prime256v1) | KEYGEN | 50 | 0 (1 to 4) | 202,242 | 68075ca7 |
| secp256k1 | SIGN | 30 | 0 (1 to 2) | 174,094 | 82bc111c |
| secp256k1 | ECDH | 30 | 0 (1 to 2) | 168,739 | 3df30e54 |
| secp256k1 | KEYGEN | 30 | 0 (1 to 2) | 148,243 | c1f7b28e |
| brainpoolP256r1 | SIGN | 30 | 0 (1 to 2) | 229,532 | 0dbf04db |
| brainpoolP256r1 | ECDH | 30 | 0 (1 to 2) | 227,525 | 3f513838 |
| brainpoolP256r1 | KEYGEN | 30 | 0 (1 to 2) | 207,377 | 93592482 |
| P-384 (secp384r1) | SIGN | 10 | 0 | 760,252 | 6af4b2e6 |
| P-384 (secp384r1) | ECDH | 10 | 0 | 754,358 | a193f43b |
| P-384 (secp384r1) | KEYGEN | 10 | 0 | 655,206 | d479e3f9 |
| brainpoolP384r1 | SIGN | 10 | 0 | 792,447 | f3acf159 |
| brainpoolP384r1 | ECDH | 10 | 0 | 783,276 | 423c4ea2 |
| brainpoolP384r1 | KEYGEN | 10 | 0 | 702,591 | ede6346c |
| P-521 (secp521r1) | SIGN | 10 | 0 | 2,054,980 | bdbcd276 |
| P-521 (secp521r1) | ECDH | 10 | 0 | 2,018,874 | 0d2bf9a5 |
| P-521 (secp521r1) | KEYGEN | 10 | 0 | 1,743,960 | a16a9b41 |
| brainpoolP512r1 | SIGN | 10 | 0 | 1,314,281 | e030b68c |
| brainpoolP512r1 | ECDH | 10 | 0 | 1,290,422 | 91097ac4 |
| brainpoolP512r1 | KEYGEN | 10 | 0 | 1,158,685 | 37af0fdf |

Each shard ran 10 keys with `CT_SHARDS=100` (for example `make ct
CT_CURVES=secp521r1 CT_SHARDS=100 CT_SHARD=0`), with two public jobs before
every keyed job but the first, and the fourth job of each shard repeating
the second one's data. Every job of a curve and operation took the same
cycles and issued the same micro-ops at the same cycles, and every result
was checked against the reference model. `make ct-report` merges the files
in `dv/ct/results` and fails while shards are missing or ran on another
RTL, as it does now. On this loaded 8-core machine, seven shards at a time
beside the other runs, a 256-bit shard of 11 jobs took 5 to 26 minutes, and
on the previous revision a P-521 shard took 65 to 75 minutes.

### Coverage, proofs and mutants

`make coverage` ran on the previous RTL, before the entropy feed's reset and
the sequencer's split, on its default list: the 15 unit runs, `TOP_RUNS` with
`verify.1.1`, `verify.1.2`, `field_raw.1.2`, `field_raw.1.3` and
`even_order.1.0` on `isk_top_v` (36 runs), and `TOP_F_RUNS` and
`TOP_F_V_RUNS` with `keyed_operands.1`, `key_slots.1` and `rng_pause.1` on
`isk_top_f` (17 runs). `verify.1.1`, `field_raw.1.2`, `field_raw.1.3` and
`even_order.1.0` ran after the others on the same simulators, and
`make coverage-report` then merged the whole list. Every run passed. It measured 99.7% of lines (3,760 of 3,773) and
99.1% of branches (1,755 of 1,771) of `rtl/`, without the generated
microcode ROM and entry table, which are measured as words. All 58 cover
points of the test plan were hit, and 2,702 of the 2,704 microcode words,
every one of which an entry reaches, were fetched. `dv/cov/rom_misses.txt`
lists the other two with the reason no run fetches them.

`make formal` passes formal-arb, formal-ring, formal-mmul (10 tasks) and the
equivalence proofs of surviving mutants. formal-mmul's `product` task
compares the sum of 8 by 8 word products with the integer product for all
2^32 pairs of 16-bit factors by enumeration in Verilator, because no solver
here decided that equivalence within 300 s.

`make mutants` runs the 82 rows of the mutant table (M01 to M88, less the
five whose copies slang rejects and M14, whose line is gone). In the test
command on this revision 67 are killed, 13 proved equivalent in `dv/eqy`,
and M57 and M86 waived, so none survives. M69 is killed by the blinding
multiplier's checker in test-scal-f, M75 is proved by k-induction with
reset in the first cycle and resets of any length after it, and M85 by comparing the 36 multiplier tree
instances of the two copies.

`.ci/run` on a clean clone of this revision, less this paragraph and the
figure in the table above, took 925 s (15.4 minutes) on this 8-core machine
with nothing beside it. The longest checks were `test-top-f` (605 s of wall
time, 1,306 s of CPU), `test-top` (595 s, 1,355 s), `ct-short` (361 s),
`eqy-mutants` (258 s) and `formal-mmul` (146 s). The compiler cache served
1,418 of 1,843 compiles. An earlier run on the same code, beside the
sequencer's layout, seven `make ct` shards and `make perf`, took 1,307 s.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a test
that does not pass, with its reason.

- `make ct` is short of the 1,000 keys and nonces per curve that the
  constant-time target names. Of 1,000 keys per operation it has run
  50 on P-256, 30 on secp256k1 and brainpoolP256r1, and 10 on
  P-384, brainpoolP384r1, P-521 and brainpoolP512r1, each for SIGN, ECDH
  and KEYGEN, and every job of a curve and operation was alike. The
  remaining shards (for example `make ct CT_CURVES=secp521r1 CT_SHARDS=100
  CT_SHARD=1`) need some 200 to 350 hours of one core for P-521 alone at the
  rates above, so the full run must be spread over many machines. The lean
  simulator reaches about 1.45 times the cycles per second of the simulator
  with every checker; `-O2`, `-O3` and threads were not measured. Shard 0
  of every curve ran on this revision's RTL. The other shards ran on the
  previous RTL (`rtl/` tree fc9ba55c), before the entropy feed's reset and
  the sequencer's split, so `make ct-report` fails on them until they run
  again.
- Both builds meet 450 MHz as synthesized (`make synth`), but with ideal
  clocks, no placement and no wire load, and no whole build has been laid
  out. The margin of +414 ps (V) and +380 ps (F) is what placement and wires
  may take. `make coverage` and `make test-gate` ran on the previous RTL,
  before the entropy feed's reset, the sequencer's completion count tree
  and the split of its files.
- `isk_seq` synthesized alone with every input arriving at 60% of the
  period (`make pnr-synth UNIT=isk_seq ISK_INPUT_SHARE=0.60`, timed with
  OpenSTA at the slow corner with ideal clocks) misses by 136.5 ps (total
  -19,942 ps over 213 endpoints), every failing path from `s_start_slot`
  into a job's registers. The completion count, which missed by 115.8 ps
  with only the ready, completion and event inputs at 60%, is now an adder
  tree and meets with +17.5 ps. At the 20% of `constraint.sdc` nothing
  fails.
- `make pnr` has no routed result for the sequencer. After two attempts its
  top level fails setup in the clock-tree stage at WC by 228.2 ps (best
  figure, with placement parasitics, over 359 endpoints at the job blocks'
  `grant` inputs) and hold by 345.5 ps at the blocks' inputs, and detailed
  placement of the hold buffers then fails. The issue loop broadcasts the
  port room and AUX ready registers to all sixteen blocks and gathers their
  requests across the die in one cycle. Copies of those registers beside
  each block, which keep the function, and a minimum input delay that
  covers the block's own clock tree are the next steps. The ring and the
  multiplier are routed only at reduced sizes. The reduced lane (16-bit
  words, one-word chunks, four-word operands) leaves the real lane's 64-bit
  array (about 294,000 cells) without a layout, and `make test-mmul` does not
  simulate those parameters. The sequencer's layout ran on its RTL before
  the split of its files and its completion count tree.
- `make test-gate` has run on the routed netlist of the DMA only; the ring,
  the sequencer and the lane pass on their synthesized netlists, and
  `make test-gate-top` has run with the synthesized netlists of the DMA,
  the ring and the flat sequencer but not the lane. The sequencer's
  testbench issues few micro-ops in its 400 cycles (6,425 compared output
  bits), and its issue payloads are compared only while their valid is
  asserted. `make test-gate-top` runs one verification run on secp256k1
  (VERIFY and KEY_CHECK jobs) and compares the netlist run with the RTL run
  only by its results, its job count and its cycle count, and the checkers
  bound inside the swapped unit do not run there.
- `make formal-seq` (the sequencer's issue order and bounded grant with free
  job contexts) does not decide: its base case passes at depth 2, but the
  induction and abc pdr each ran out of their 900 s. It is kept out of
  `make formal`. The bounded grant is checked in every simulation by
  `isk_seq_chk` (a job loses fewer than 16 cycles in which it requests, per
  port).
- The two mutant waivers allowed are taken by M57 and M86.
- `make coverage` is not in the test command. Its runs took about an hour,
  three at a time on a loaded machine. Two reachable microcode words are
  fetched by no run: VERIFY's SIG_INVALID for an invalid r from p - 2n to
  below p - n, which no verify class draws, and ECDH's INFINITY, which needs
  a context whose n is not prime. The status cover points are also hit by
  the ring unit test, whose testbench chooses the statuses.
- The test command has not been timed on a 2-core machine. Its checks take
  about 7,000 s of CPU in all, so it should take a little over an hour
  there, within the 120 minutes allowed, but the memory of two whole-top
  compiles at once was not measured on a small machine (`TOP_SERIAL_BUILD=1`
  runs them one at a time).
- The random mix (`random.1` to `random.3`), `keyed.1.1` and `keyed.1.2` and
  the other runs of `TOP_EXTRA_RUNS` and `TOP_F_EXTRA_RUNS` are not in the
  test command; they run in `make test-top-long`. Each top-level run has a
  2,400 s wall-clock limit, which a heavily loaded machine can exceed.
- SIGN on a curve whose n is composite writes an s that is no signature,
  because the engine inverts k by Fermat's little theorem. VERIFY then gives
  OpenSSL's answer, which inverts the same way.
- On curves with p > 2n SIGN reduces x mod n bit by bit. Its micro-op trace
  is identical across nonces in the instruction-level model, but `make ct`
  has not run on such a curve.
- The secret-register checker tracks only registers that a KLD wrote.
  Copies of key-derived values, nonces and KEYGEN's key are covered only by
  the check that a whole SCRUB of the slot precedes the completion.
- `kill_entropy` cannot see whether a killed job was already waiting for
  entropy when its read failed; `test-scal` checks that case at the unit.
- An AUX micro-op is issued only to a unit that was ready a cycle before and
  was given nothing in the two cycles before, so one AUX unit takes at most
  one micro-op every three cycles. `make perf` shows no loss from it.
- The modulus table (32 x 576 bits, four read ports at once) and the ALU
  result queue (10 x 576 bits) are flop banks rather than macros, so `make
  synth` allows inferred arrays up to the size of the microcode ROM.
- A lane takes 6 cycles from accepting an MMUL to its first step at nw <= 4
  against the plan's 4, because it reads both sources through one read port,
  and the ALU takes about 14.5 cycles from issue to done under load against
  the plan's 8.
- The ALU gathers all beats of an operand and computes at full width rather
  than one beat per cycle with carries between beats.
- A multiplier lane holds about 21,000 flops of per-phase operand and
  modulus buffers; a shared operand pool would roughly halve that.
- The testbench's coalescing model holds only the value after a register
  write, so it leaves unchecked an s_axil read taken at the edge after the
  write; `coal_write_timing` checks those reads directly. The unit test of
  the error log does not read at the edge after a CLEAR or a POP.
