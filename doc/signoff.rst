Sign-off
========

Release 1.1 is checked by simulation against the OpenSSL reference model,
proofs at small sizes, planted faults, coverage and synthesis of both builds,
and by the layout of the four units of ``make pnr`` on ASAP7 at 450 MHz (2,222
ps). The README lists the headline figures, each with its target, the make
target that measured it and the tree hash of ``rtl/`` that it ran on (``git
rev-parse HEAD:rtl``). A figure holds while ``rtl/`` has that tree hash. After
any change to ``rtl/`` you must run its target again.

Unless stated otherwise, wall-clock times below were measured on a
shared 8-core machine with other runs beside them, so they vary from run to
run. Cycle counts do not.

Simulation and performance
--------------------------

The test command (``make lint elab test formal mutants``) runs every unit
test, the per-change top-level runs of both builds, ``ct-short``, the proofs
and the mutant table in one pool of ``nproc`` jobs. On ``rtl/`` tree
e3a6b531, run by ``.ci/run`` on a clean clone on the 8-core machine with
nothing beside it, it took 1,170 s, and its longest checks were these:

================  ============  ===========
Check             Wall time     CPU time
================  ============  ===========
``test-top``      719 s         1,276 s
``test-top-f``    588 s         1,412 s
``ct-short``      322 s         577 s
``eqy-mutants``   216 s         706 s
``formal-issue``  176 s         216 s
================  ============  ===========

The compiler cache served 1,532 of 2,048 compiles in that run.

On ``rtl/`` tree 301590f2 the same command on a clean clone on 8 cores, with
``TOP_SERIAL_BUILD=1`` and ``make synth-f`` running beside it, took 1,745 s
and passed every check. ``test-top`` took 1,546 s (3,837 CPU s) and
``test-top-f`` 455 s (1,772 CPU s) in the shared pool, and the 30
per-change mutant rows gave 29 killed and 1 proved equivalent. On two cores
(``taskset -c 0,1``) of the same machine, with a layout on four others, it
took 5,211 s and passed every check, with ``test-top`` at 3,091 s and
``test-top-f`` at 1,039 s.

``make perf`` runs two tests on the simulator with the lane probe
(``ISK_LANE_PROBE``), one process each. The ``perf`` test queues 64 VERIFYs
on one ring, on secp256k1 and on P-256, and the ``perf_ed`` test queues 64
ED_VERIFYs on edwards25519 in the same way. The ring's in-flight limit is 16,
so 16 verifications run at once until the queue empties. Each test loads its
curve first, then counts the cycles from the first descriptor written to the
last record checked, and divides them by 64 for the amortized cycles per
verification. Over the same span the lane probe adds up the busy multiplier
lanes of every cycle, and the lane use is that sum over four times the span.

The ED_VERIFYs carry valid signatures that the reference model draws. Before
the span starts the model predicts every one and takes its verdict from
OpenSSL's Ed25519 verification through ``EVP_DigestVerify``. The test fails
when the model finds a signature invalid or EVP gives fewer verdicts than
there are jobs, and each completion record is checked against the model's
verdict as it is collected. A run with any error, a failed curve load among
them, prints its figures as not measured.

=========================================  ==================  ==============
Figure of ``make perf``                    Test                Target
=========================================  ==================  ==============
secp256k1 VERIFY, cycles each              ``perf``            at most 11,250
P-256 VERIFY, cycles each                  ``perf``            at most 11,250
edwards25519 ED_VERIFY, cycles each        ``perf_ed``         at most 11,250
Lanes busy, each of the three curves       ``perf``,           at least 65%
                                           ``perf_ed``
=========================================  ==================  ==============

Each figure line prints its target beside it, and a figure that misses it
also prints ``target missed``. ``make perf`` fails when a test's run fails,
ends without its passed line, leaves out one of its figure lines, or prints
a figure that is not measured or misses its target.

On ``rtl/`` tree 301590f2 ``make perf`` printed these figures, the same as
on tree f475b92f. The VERIFY figures are those of release 1.1. Bus traces
of ``perf`` and ``perf_ed`` on trees e36ebc3d and 301590f2 show every
address and data beat in the same cycle.

=========================================  ===========================
Figure                                     Value
=========================================  ===========================
secp256k1 VERIFY, cycles each              9,050 (579,253 for 64)
P-256 VERIFY, cycles each                  9,504 (608,307 for 64)
edwards25519 ED_VERIFY, cycles each        6,869 (439,633 for 64)
Lanes busy, secp256k1 / P-256              75.2% / 76.9%
Lanes busy, edwards25519 ED_VERIFY         94.5%
=========================================  ===========================

An ED_VERIFY issues fewer products than a P-256 VERIFY (3,253 against
3,713 in the microcode simulator) and far fewer ALU micro-ops (2,841
against 4,061), so the lanes rather than the ALU set its rate.

``make perf-widths`` loads one curve per width and runs 32 verifications with
16 in flight on one ring. Every result is checked against the reference
model, and the target fails when a run fails or its lane use is not measured
or below 65%. At 192 bits the 32 verifications take 6,249 cycles each and at
521 bits 109,294 on tree 8e372444. On trees e36ebc3d and 301590f2 every
width gave the same figures except 521 bits, at 109,554 cycles each and
91.0% lane use. Both trees run the same 241,764 products at 521 bits, but
bus traces show each job's operands at other host addresses. The testbench
draws its poll intervals and its operand offsets from one random stream, and
the 521-bit CTX_LOAD ends 48 cycles later on e36ebc3d, which would move the
layout. This was not confirmed. The 192-bit lane use has the thinnest margin, because there
the ALU's issue-to-done latency limits the rate. ``make test-mmul`` also feeds one lane continuously
at 256 and 521 bits and reports its use.

``make perf-rsa`` runs the ``perf_rsa`` test on a build F simulator with the
lane probe, in three parts that run as separate processes. Parts 0 and 1 each
run one MODEXP with random m, b and e of full length alone, at 2,048 and
4,096 bits, on a bus that answers at once and in order. They count the cycles
from the first descriptor read to the write of the completion record, so the
loads, R^2 mod m, the table and the result store are included. Part 2 queues
eight 1,024-bit MODEXPs with 1,024-bit exponents on one ring, and they bind
both long contexts of every lane. Its lane use is the share of lane cycles in
which a step enters the array, counted from the first product step of the
job that starts last to the last product step of the job that ends first, so
that all eight run their products for the whole span. For each lone MODEXP
the probe also reports the long product's steps per cycle and its serial
tail. A product's cycles run from its first step's grant to its last step's,
both counted. Its tail runs from its last step to the write of its last
result row, and to the first step of the next product. Every result is
checked against the reference model. The target fails when a part fails or
times out, leaves out one of its figure lines, or prints a figure that misses
its target.

On ``rtl/`` tree 301590f2 ``make perf-rsa`` printed these figures.

==================================================  ===========================  ==================
Figure                                              Value                        Target
==================================================  ===========================  ==================
2,048-bit MODEXP alone, descriptor fetch to record  1,419,617 cycles             at most 1,450,000
4,096-bit MODEXP alone, descriptor fetch to record  11,556,843 cycles            at most 11,800,000
Lanes busy, eight 1,024-bit MODEXPs, two per lane   92.1% over 360,452 cycles    at least 85%
Long product at 32 words                            512 steps in 519 cycles      none
Serial tail at 32 words, to the result / next step  27 / 30 cycles               none
Long product at 64 words                            2,048 steps in 2,063 cycles  none
Serial tail at 64 words, to the result / next step  43 / 46 cycles               none
==================================================  ===========================  ==================

A lone product thus takes 549 cycles at 32 words and 2,109 at 64, as in
``make test-mmul-long``, and a step enters the array in 0.987 and 0.993 of
the cycles of its product. The gaps are one cycle in every fourth iteration,
in which the context fetches the next row of B from the store. The 2,582
products at 2,048 bits and the 5,478 at 4,096 take all but 2,159 and 3,833
cycles of the job, so the loads, the doublings, the moves and the store cost
less than 0.2%. Against the design's 512 + 25 and 2,048 + 41 cycles per
product, the row fetches of B add 7 and 15 cycles and the serial tail 5. In
part 2 a product takes 256 cycles from its first to its last step, because
the two contexts of a lane share the array's turns, and 22 more until the
context's next product starts, so each lane takes 256 steps in every 278
cycles. With other runs beside them, part 1 took 1,840 s, part 0 219 s and
part 2 65 s.

Release 1.1's tree 8e372444 gave 1,419,569 and 11,556,795 cycles and 92.1%
over 360,683 cycles. In build F each long load now clears both staging RAMs
for 16 cycles before it reports done, so each of a MODEXP's three loads
ends 16 cycles later. The eight jobs of part 2 start further apart, which
shortens the span in which all eight run.

``make test-top-long`` runs the 256-bit runs that the test command leaves out,
the random mix among them, and the curves wider than 256 bits.
``make test-top-long-f`` does the same on ``isk_top_f`` with the other keyed
curves and every build V run. The two lists hold 31 and 72 runs.
On ``rtl/`` tree e3a6b531 ``make test-top-long-f`` ran its 72 runs, four at
a time, in 6,446 s, and every run passed. The longest were the keyed jobs on
secp521r1 (3,827 s) and brainpoolP512r1 (2,843 s). The 31 runs that ``make test-top-long`` adds on ``isk_top_v`` then ran with
``-o test-top-long-f``, so that the build F list did not run twice, four at
a time, in 2,761 s, and every run passed. The longest was ``field_raw.1.7``
(1,992 s).

``make test-top-seeds`` and ``make test-top-seeds-f`` run the random mix of
build V and the keyed random mix of build F once on each seed in ``SEEDS``.
On ``rtl/`` tree e3a6b531 they ran 20 seeds each (4001 to 4020 and 5001 to
5020), and all 40 runs passed.

Constant time
-------------

``ct-short`` runs five jobs per operation on P-256 in the test command and
counts cycles from a job's first to its last issued micro-op. In SIGN and
KEYGEN the fifth job forces a redraw and is reported apart (226,981 and
202,641 cycles). Its AXI slave answers reads and write responses oldest
first.

``make ct`` runs SIGN, ECDH and KEYGEN over ``CT_KEYS`` keys (1,000) per curve
on a lean build F simulator. The keys of each curve in ``CT_CURVES`` and
operation in ``CT_OPS`` are shared among ``CT_SHARDS`` simulations, and
``CT_SHARD=i`` runs only share i, for example::

    make ct CT_CURVES=secp521r1 CT_OPS=sign CT_SHARDS=100 CT_SHARD=1

Each shard writes ``dv/ct/results/<curve>.<operation>.<shard>.txt`` under a
header that names its make command and the tree hash of ``rtl/``, and
``make ct-report`` merges the committed files. It fails on fewer keys than
``CT_KEYS`` for any curve and operation, a missing shard, a
differing cycle count or micro-op hash, results from another ``rtl/`` tree
than ``CT_REPORT_RTL``, or a line it cannot parse. ``CT_REPORT_RTL`` defaults
to release 1.0's tree (e3a6b531), on which the committed results ran, so
that they stay checkable while ``rtl/`` changes; give
``CT_REPORT_RTL=$(git rev-parse HEAD:rtl)`` to check results of the current
tree. The test plan describes the probe, the public jobs run
before every keyed job and the redraws.

All results below ran on ``rtl/`` tree e3a6b531. Every curve and operation
ran its directed set. The 256-bit curves ran shards of ``CT_SHARDS=10``
(100 keys each), P-384 and brainpoolP384r1 shard 0 of ``CT_SHARDS=100``
(10 keys each), and P-521 and brainpoolP512r1 their directed sets only.
Shards 0, 1, 2 and 9 and every directed set ran two public jobs before each
keyed job (``CT_MIX=2``). Shards 3 and 4 of secp256k1 and brainpoolP256r1,
shard 3 of P-256 and shards 6 to 8 of P-256 KEYGEN ran with ``CT_MIX=0``, so
that the mix stays
on a share of the keys at a lower cost. Within each curve and
operation every job, random and directed, took the same cycles from first
to last issue and from start to done (103 cycles more for SIGN and KEYGEN
and 106 for ECDH) and issued the same micro-ops at the same cycles, and
every result matched the reference model. The redraws are kept apart, and
each took 331 to 661 cycles more than the other jobs.


==================  =========  ========  ===========  ==========  ========
Curve               Operation  Directed  Random keys  Cycles      Hash
==================  =========  ========  ===========  ==========  ========
P-256               SIGN       24        400          226,650     555991fe
P-256               ECDH       21        400          227,636     618eecfc
P-256               KEYGEN     19        800          202,310     b597c630
secp256k1           SIGN       24        600          175,203     81add1bc
secp256k1           ECDH       21        600          170,137     5a41cbb5
secp256k1           KEYGEN     19        600          149,351     274d2521
brainpoolP256r1     SIGN       24        600          229,406     c1d1ad30
brainpoolP256r1     ECDH       21        600          227,640     cba36960
brainpoolP256r1     KEYGEN     19        600          207,250     6d9f3cda
P-384               SIGN       24        10           760,800     6417c8eb
P-384               ECDH       21        10           755,112     ae09ff90
P-384               KEYGEN     19        10           655,753     5e5e1ab5
brainpoolP384r1     SIGN       24        10           797,765     c1c49e33
brainpoolP384r1     ECDH       21        10           788,690     694655cc
brainpoolP384r1     KEYGEN     19        10           707,908     9905a62d
P-521               SIGN       24        0            2,055,691   80928163
P-521               ECDH       21        0            2,019,070   d95bf13f
P-521               KEYGEN     19        0            1,744,670   b5a281e0
brainpoolP512r1     SIGN       24        0            1,321,131   06812905
brainpoolP512r1     ECDH       21        0            1,297,384   dd6ac461
brainpoolP512r1     KEYGEN     19        0            1,165,534   1f15b300
==================  =========  ========  ===========  ==========  ========

``make ct-report`` therefore fails. On the 256-bit curves 3,800 keys are
missing in all, 400 per operation on secp256k1 and brainpoolP256r1 and 600,
600 and 200 for SIGN, ECDH and KEYGEN on P-256. 990 keys per operation are
missing on P-384 and brainpoolP384r1 and 1,000 on P-521 and
brainpoolP512r1. At the lean simulator's 28,600 cycles per CPU second the
missing 256-bit keys take about 8 core-hours of simulated cycles, and the
wider curves about 136 more. Shard 4 of secp256k1 and
brainpoolP256r1 and shard 3 of P-256 ran with ``CT_MIX=0``, three at a time
at normal priority on three cores, in 25 to 30 minutes for the three
operations of a shard. A 100-key shard of a 256-bit curve with
``CT_MIX=0`` took 55 to 80 minutes at nice 19 beside a coverage run, a
layout and the test command, and with ``CT_MIX=2`` 16 to 25 minutes with
four shards and a layout beside it. A directed set of P-521 took about
37 to 50 minutes. The lean simulator runs about 1.45 times the cycles per second
of the simulator with every checker.

MODEXP
~~~~~~

``make ct-rsa`` checks build F's MODEXP rule on the same lean simulator. For
each length of m in ``CT_RSA_BITS`` (1,024 and 2,048) it shares
``CT_RSA_KEYS`` jobs (100) with random m, b and e among ``CT_SHARDS``
simulations, as ``make ct`` does, and runs the directed set of that length
from ``dv/tests/cases/ct_modexp.txt``. m is odd with its top bit set, b is
below m, and e has m's length with its top bit set. ``CT_SHARD`` runs only
the shards it lists and ``CT_DIRECTED=1`` only the directed sets, for
example::

    make ct-rsa CT_RSA_BITS=2048 CT_SHARDS=20 CT_SHARD="14 15"

When it has run every shard and directed set, ``make ct-rsa`` ends with
``make ct-rsa-report``. Each run writes
``dv/ct/results_rsa/modexp.<bits>.<shard>.txt`` or
``modexp.<bits>.directed.txt``. Its first line names the make command, the
simulator and the tree hash of ``rtl/``, and each further line is one job:

==========  ==============================================================
Column      Meaning
==========  ==============================================================
bits        the length of m
seed        the run's seed (``CT_SEED`` + shard, or ``CT_SEED`` for the
            directed set)
job         the job's index in the run
cycles      cycles from the descriptor's fetch (its read address
            handshake) to the completion record's write address handshake
compute     cycles from the job's last read beat to the write address
            handshake of its result
seq         cycles from the start handshake to the job-done report at the
            sequencer's ports
hash        the hash of the job's micro-op record
tail        the hash of the micro-ops issued after the last read beat,
            with their cycles counted from that beat
bytes       the byte length L of e
effective   ``min(L, 512)``
kind        random, or the name of the directed case
==========  ==============================================================

The jobs of one length of m and one effective length of e form a group,
which must show one ``compute`` figure and one ``tail`` hash. Jobs of the
group whose exponents also have the same byte length must show one
``cycles``, one ``seq`` and one ``hash`` figure. The two rules differ only
for the exponents above 512 bytes, because their extra read beats move the
job's own transfers, which the interface allows. The cases of effective
length 512 therefore form a group of their own at each length of m, with
512-byte exponents beside the 520-byte and 600-byte ones.

``make ct-rsa-report`` merges the committed files. It fails when a length
of ``CT_RSA_BITS`` has no shard results or no directed set, on fewer random
jobs than ``CT_RSA_KEYS``, a missing shard, shards of different
``CT_SHARDS``, a shared seed, results from another ``rtl/`` than the current
tree or from a modified one, a directed set whose cases are not those of
the case file, a group with two figures, or a line it cannot parse.

The results below ran on ``rtl/`` tree 8e372444 with ``CT_SHARDS=20``, so
each shard holds five random jobs. At both lengths all 100 random jobs and
the directed set ran, and ``make ct-rsa-report`` passes. Within each group
every job showed the same figures, and every result matched the reference
model. The figures are those of tree e6ced392, on which the same runs had
been made before.

=====  =======  ======  ========  =========  =========  =========  ========
Bits   e bytes  Random  Directed  Cycles     Compute    Seq        Hash
=====  =======  ======  ========  =========  =========  =========  ========
1,024  128      100     6         362,073    361,844    362,059    3128af6c
1,024  512      0       2         1,425,777  1,425,524  1,425,763  bc4ac405
1,024  520      0       1         1,425,778  1,425,524  1,425,764  1d0a8e29
1,024  600      0       1         1,425,783  1,425,524  1,425,769  c8ae7d4d
2,048  256      100     6         1,419,569  1,419,308  1,419,555  53796bf3
2,048  512      0       2         2,825,025  2,824,748  2,825,011  a9b1d923
2,048  520      0       1         2,825,026  2,824,748  2,825,012  815e149f
2,048  600      0       1         2,825,031  2,824,748  2,825,017  89734bbb
=====  =======  ======  ========  =========  =========  =========  ========

At 1,024 bits the jobs with a 128-byte exponent share the tail hash
228696c6, and the jobs of effective length 512 share 8e1f5db3. At 2,048
bits they share 1407c97d and 82f79bf5. A 520-byte exponent takes one cycle
more from fetch to record than a 512-byte one and a 600-byte exponent six,
and the extra cycles all fall before the last read beat. The random column
counts the shards' jobs, and each directed set also runs one job with
random data first.

At about 9,500 cycles per CPU second a 1,024-bit job takes about 40 CPU
seconds and a 2,048-bit job about 150, so the 100 random jobs take about 65
CPU minutes at 1,024 bits and 4 CPU hours at 2,048 bits. The directed sets
take about 15 and 40 CPU minutes. With five runs at a time beside other
work, the 2,048-bit shards took 384 to 802 s each and its directed set
1,664 s.

Coverage
--------

``make coverage`` builds instrumented simulators, runs the unit runs and the
top-level runs of its default lists, and ``make coverage-report`` merges
them. The report fails below 90% of the lines or branches of ``rtl/``, on
a cover point of the test plan that no run hits unless
``dv/cov/cover_misses.txt`` lists it with its reason, and on a reachable
microcode word that no run fetches unless ``dv/cov/rom_misses.txt`` lists
it.

``dv/cov/exclusions.txt`` lists the excluded lines, each with its reason.
They are the default arms of state machines whose every code is named, the
constant functions that size the multiplier tree, and the generated
microcode ROM and entry table, which are measured as microcode words
instead. The test plan gives the run lists, their run time and the listed
word. A listed word that a run fetches also fails the report, so the list
cannot go stale.

Release 1.0's tree e3a6b531 passed ``make coverage`` with 99.7% of lines,
99.1% of branches, all 58 cover points and 2,703 of 2,704 reachable words.
The MODEXP tree 8e372444 adds 31 long-mode cover points, the lane's long
mode unit run and ``modexp_pieces.1`` to the lists. It passed ``make
coverage`` with 99.6% of lines (5,022 of 5,041), 99.0% of branches (2,535
of 2,561), all 89 cover points and 2,822 of 2,823 reachable words, over
95 runs that all passed. The one word that no run fetches is the word that
release 1.0 listed, and ``dv/cov/rom_misses.txt`` gives its reason.

Proofs and mutants
------------------

``make formal`` runs ``formal-arb`` (the bounded grant of the issue arbiters),
``formal-ring`` (ring order, exactly-once completion and slot safety for two
rings and four slots, by induction), ``formal-mmul`` (one lane at 8-bit words
against multiply-then-reduce, ten tasks at two-word moduli, and one long
product at nine words with a free low word of A, with its Verilator run) and
the equivalence proofs of surviving mutants in ``dv/eqy``. The test plan gives
each task's depth. The ``product`` task of ``formal-mmul`` enumerates all 2^32
pairs of 16-bit factors in Verilator, because none of the installed solvers
decides that equivalence within 300 s.

``make formal-issue`` proves, without a bound, that each issue port of the
sequencer grants every job within 16 cycles in which its masked request is
raised, however the requests come and go, at the full 16 jobs with one unit
and with five. It runs in ``make formal``.

``make formal-seq`` proves the sequencer's issue order and bounded grant with
free job contexts, with the long-mode ports connected and ``long_ready``
constrained as ``isk_mmul`` promises. Its proof tasks are k-induction at
depth 2 with bitwuzla. On ``rtl/`` tree 8e372444 ``make formal-seq`` ran its
tasks one at a time on a shared machine, and ``prove_mul`` passed in 62 s,
``prove_alu`` in 55 s and ``prove_aux`` in 74 s, so the MUL port's
properties, the ones on long targets among them, are proven on this tree.
Earlier runs with yices took 567 s for ``prove_alu`` and 349 s for
``prove_aux``, and left ``prove_mul`` undecided at 900 s twice. With every
assertion kept, ``prove_mul`` was also tried with boolector and with abc pdr,
and neither decided it within 1,800 s. Abc pdr proved 21 of its 24
assertions and left open the grant whenever a job requests, the order's
lack of cycles and the bound on lost cycles plus jobs ahead.
In the same run ``cover_mul`` reached its three cover points in 219 s, and
``cover_aux`` reached a grant after 15 lost cycles in 307 s but not its
cover of two held AUX micro-ops, which the proof's assumption on unit
readiness makes unreachable. The target took 720 s and ended with 4 passed
and 1 failed. ``cover_aux`` stays a listed unreachable cover, so
``make formal-seq`` is not part of ``make formal``.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the one test that the row names. The table holds 90 rows,
M01 to M98 less M14, M21 and M97, whose lines ``rtl/`` no longer contains,
and five whose copies slang rejects. M21 faulted the pulse register of the
ring index clear and M97 the long store engine's own write count, and both
registers are gone, because the register commands now act in the write's
cycle and the master keeps one count of its writes. On ``rtl/`` tree e3a6b531 the 82 rows up to M88 ran.
Of these, 67 are killed and 13 are proved equivalent in ``dv/eqy`` (listed
in ``dv/mutants/equivalent.txt``). M57 and M86 survive and are waived with
their reasons in ``dv/mutants/waivers.txt``, so no mutant survives without a
waiver. Those rows have not run again on the MODEXP RTL.

Rows M89 to M98 were drawn among the lines that MODEXP added or changed.
They ran on ``rtl/`` tree e6ced392 with
``make mutants MUTANT_IDS="M89 ... M98" POOL_PHASES=mutants``, and all ten
are killed:

===  ====================  ==================  ================================
Row  File                  Catching test       Killed by
===  ====================  ==================  ================================
M89  ``isk_dma_lwr.v``     ``test-dma``        the cycle watchdog
M90  ``isk_dma_lrd.v``     ``test-dma``        ``a_wr_all``
M91  ``isk_mmul_lctx.v``   ``test-mmul-long``  the LCMP flags
M92  ``isk_dma_lwr.v``     ``test-dma``        the long store read order
M93  ``isk_dma_lwr.v``     ``test-dma``        the long store read order
M94  ``isk_seq_decode.v``  ``test-seq-v``      ``read_event_pending``, build V
M95  ``isk_dma_lwr.v``     ``test-dma``        the cycle watchdog
M96  ``isk_dma_lrd.v``     ``test-dma``        the long load values
M97  ``isk_dma_lwr.v``     ``test-dma``        ``a_writes``
M98  ``isk_seq_window.v``  ``test-seq``        ``write_event_pending``, build V
===  ====================  ==================  ================================

M98 lets an LMVO issue while a short product of its job is on the lanes. It
survived ``test-seq`` until the long products program of the sequencer test
put an MMUL on the lanes just before its LMVO.

M94 takes the B operand of a SEL out of the scoreboard. Its catching test is
now the build V half of the sequencer test, which runs SELs on results still
in flight, and it is killed there on ``rtl/`` tree 8e372444
(``dv/mutants/run.sh --row``), where the ALU reads a register before its
writer has written it.

Synthesis of the whole builds
-----------------------------

``make synth`` synthesizes one multiplier lane, then each build around the
four lanes as black boxes, joins the netlists, floorplans them and times the
result by unit at the slow corner at 2,222 ps. It fails on a latch or
combinational loop in the synthesis logs and on any figure missing from its
report, and it lists the worst failing paths of each unit with their logic
depth in
``build/syn_top_<build>/reports/asap7/isk_top_<build>/base/isk_timing.txt``.
``SYNTH_TIMING_STAGE=1_synth`` times the joined netlist as synthesized instead
of after the floorplan's timing repair. Each build is synthesized module by
module, because Yosys's coarse passes take too long on a whole build
flattened. The joined netlist has no placement, an ideal clock and no
wire load, so these figures are no sign-off of timing.

Synthesis defines ``ISK_ASAP7_MACROS``, and ``isk_ram_sp`` then places each
array on the platform's one-port macros. Each 96-row half of a lane's
long-operand store sits on two ``fakeram7_64x256`` macros, so the four lanes
hold 16 of them. An array of at most 4,096 bits that no macro fits (the
16 x 128-bit buffers of the long DMA engines, for example) is kept in flops,
and a larger one stops elaboration. The long contexts' rows of m and the
accumulator banks are flops by design. The other inferred arrays of over
4,096 bits in flops are the microcode ROM, the modulus table, the ALU result
queue and the lane's phase buffers, as ``syn/top_v/config.mk`` and
``syn/lane/config.mk`` state.

The sequencer registers its issue decision. Each issue port has an output
register and a skid entry, and jobs are granted from the ports' registered
room, so no unit's ready reaches a job scoreboard in the same cycle.

The results on ``rtl/`` tree a446b66a are:

=====  ===============  ===========  =====  =========  ==========  =======
Build  Stage            Worst slack  TNS    Cells      Area (um2)  Flops
=====  ===============  ===========  =====  =========  ==========  =======
V      as synthesized   +316 ps      0 ps   2,904,746  444,588     364,981
V      after floorplan  +316 ps      0 ps   2,915,151  445,044     364,981
F      as synthesized   +318 ps      0 ps   2,981,447  457,648     372,135
F      after floorplan  +318 ps      0 ps   2,990,375  458,039     372,135
=====  ===============  ===========  =====  =========  ==========  =======

Area includes the macros, and the flop count leaves them out. By unit, after
the floorplan, a unit's slack is that of the paths ending in its registers
and macros, and ``top`` holds the glue outside the units:

=====================  ============  ============  ============  ============
Unit                   V slack       F slack       F cells       F flops
=====================  ============  ============  ============  ============
``u_regs``             +1,126 ps     +1,194 ps     24,461        3,479
``u_ring``             +650 ps       +636 ps       75,277        11,740
``u_dma``              +598 ps       +593 ps       108,785       18,397
``u_seq``              +316 ps       +318 ps       179,766       12,257
``u_ctx``              +712 ps       +704 ps       225,642       25,308
``u_pre``              +798 ps       +824 ps       19,486        2,213
``u_scal``             +843 ps       +599 ps       111,355       11,750
``u_mmul`` (4 lanes)   +650 ps       +663 ps       2,038,440     261,288
``u_alu``              +660 ps       +712 ps       164,601       20,392
``u_opm``              +633 ps       +653 ps       33,527        4,019
``g_key.u_key``                      +579 ps       9,035         1,292
``top``                +1,293 ps     +1,293 ps     0             0
=====================  ============  ============  ============  ============

On the release tree e3a6b531, before long mode, the same target gave +519 ps
(V) and +549 ps (F) with 1,974,063 and 2,036,391 cells as synthesized.

On ``rtl/`` tree 301590f2, where the register commands act in the cycle of
their write, ``FETCH`` counts a descriptor at its grant, the AXI master keeps
one count of its writes and ``m_axi_bready`` comes from registers, ``make
synth`` gave these figures after the floorplan. It was not run as
synthesized on this tree.

=====  ===========  =====  =========  ==========  =======
Build  Worst slack  TNS    Cells      Area (um2)  Flops
=====  ===========  =====  =========  ==========  =======
V      +357 ps      0 ps   2,945,176  448,783     366,505
F      +337 ps      0 ps   3,023,610  461,946     373,646
=====  ===========  =====  =========  ==========  =======

=====================  ============  ============  ============  ============
Unit                   V slack       F slack       F cells       F flops
=====================  ============  ============  ============  ============
``u_regs``             +1,180 ps     +1,205 ps     24,308        3,428
``u_ring``             +670 ps       +608 ps       73,989        11,638
``u_dma``              +644 ps       +587 ps       108,875       18,512
``u_seq``              +357 ps       +337 ps       195,354       12,435
``u_ctx``              +726 ps       +762 ps       226,179       25,404
``u_pre``              +822 ps       +813 ps       32,506        3,488
``u_scal``             +840 ps       +667 ps       111,523       11,750
``u_mmul`` (4 lanes)   +626 ps       +643 ps       2,042,449     261,288
``u_alu``              +706 ps       +731 ps       164,579       20,392
``u_opm``              +654 ps       +636 ps       33,187        4,019
``g_key.u_key``                      +644 ps       9,059         1,292
``top``                +1,328 ps     +1,326 ps     1,602         0
=====================  ============  ============  ============  ============

The floorplans of these runs peaked at 13.7 GB (V) and 14.1 GB (F) resident.
The first floorplan of build F stopped when it reached the former 14 GB
limit of virtual memory, so ``SYNTH_MEMORY_KB`` is now 19,000,000 KiB.

On a machine shared with long simulations the lane took 30 minutes to
synthesize, the rest of build V 58 minutes and of build F 41. Joining,
floorplanning and timing one build took 10 to 13 minutes more, and timing it
again as synthesized about 6 minutes. On tree a446b66a the floorplans of
the joined builds peaked at 13.5 GB (V) and 13.9 GB (F).

``make syn-lane`` synthesizes and floorplans one lane alone and stops after
the floorplan's timing repair. The lane with long mode is compared below
with the release lane before it. Cells, area and flops are as synthesized,
and the slack is after the floorplan:

===================  ===========  ===========  ==========  ========  ===========
Lane                 ``rtl/``     Cells        Area (um2)  Flops     Worst slack
===================  ===========  ===========  ==========  ========  ===========
Without long mode    e3a6b531     293,898      40,662      40,012    +502.8 ps
With long mode       a446b66a     509,530      73,639      65,318    +566.9 ps
Difference                        +215,632     +32,977     +25,306
===================  ===========  ===========  ==========  ========  ===========

The difference is long mode with its paths into the lane, and its area
includes the four store macros (6,070 um2). The lane's total negative slack
is 0 ps. Its worst path was not read out on a446b66a. On ``rtl/`` tree
5ef7db69 it ran from ``s_uop_nw`` through the phase pick and the modulus
cache hit.

The lane netlist that both targets used was synthesized on ``rtl/`` tree
e6ced392, before ``isk_ram_sp`` kept small arrays without a macro in flops.
The lane has no such array, and its elaborated design on a446b66a differs
from that one only in the source line numbers of ``isk_ram_sp``.

Layout
------

``make pnr UNIT=<unit>`` runs the OpenROAD flow on ``isk_dma``, ``isk_ring``,
``isk_seq`` or ``isk_mmul`` from ``syn/pnr/config.mk`` and
``syn/pnr/constraint.sdc`` at 2,222 ps. Input delays are at most 20% and at
least 10% of the period, and output delays at most 20% and at least 2%, with
a BUFx2 driver and a 2 fF load. The reset is timed from the clock tree on.
The minimum input delay is 10% because with 2% the clock-tree stage of the
DMA could not repair hold against the clock's insertion delay of about
300 ps. ``ISK_INPUT_SHARE`` replaces the 20% maximum input delay of a unit,
for example to time the sequencer alone with later inputs.

``make pnr-report`` prints setup and hold slack and total negative slack at
the slow (WC) and fast (BC) corners, power, cells, area, utilization, routing
DRC count and peak memory, and fails on a missing report or a missed
criterion. The cell count leaves out fill and tap cells, which are reported
apart. ``PNR_STOP=grt`` stops the flow after global routing, and
``make pnr-report PNR_STOP=grt`` then times that stage with parasitics
estimated from the global route and lists each stage's time and peak memory.
Such a run is no release result, because nothing is detail-routed.
``PNR_CORES`` sets the flow's threads and ``PNR_MEMORY_KB`` the virtual
memory limit of every run, by default 21,000,000 KiB. The detailed router of
the four-slot sequencer peaked at 18.9 GiB, so you need about 20 GiB free for
that layout, and about 11 GiB for each of the others.

Unit sizes
~~~~~~~~~~

The DMA with its long load and store engines synthesizes to 107,046 cells,
and its detailed routing needs more memory than a 24 GB machine has, so
``make pnr UNIT=isk_dma`` lays it out part by part (``PNR_PARTS_isk_dma``).
Each of its five parts is laid out alone at full size from the same config
and SDC, as a block of the DMA would be: its pins and wires stop at M5, it
takes the block power grid, and its minimum input delay is 2% of the
period, a register's clock-to-output time, because the part's inputs come
from the DMA's registers and ports on the same clock. The parts are the read
engine (``isk_dma_rd`` with its fetch and writeback units), the write engine
(``isk_dma_wr``), the micro-op decoder (``isk_dma_decode``) and the long
load and store engines (``isk_dma_lrd``, ``isk_dma_lwr``). The wiring of
``isk_dma`` itself, which merges the engines' requests onto the shared
ports, is timed with the rest of the DMA only in ``make synth``.
``make pnr-report`` checks each part, and ``make pnr-report-block
UNIT=isk_dma PNR_BLOCK=<part>`` checks one. The parts' layouts go to
``build/pnr_isk_dma``, where ``make pnr-synth UNIT=isk_dma`` also writes
the DMA's whole netlist for the gate-level test.

The ring and the multiplier are past 40,000 cells,
so ``make pnr`` lays them out at reduced sizes set in ``syn/pnr/config.mk``,
and ``make pnr-synth`` still synthesizes the full ring and the full lane
(``UNIT=isk_mmul_lane``) for the gate-level test. The reduced layouts go to
``build/pnr_<unit>_reduced``.

==============  ==========================================  ======================================
Unit            Laid out as                                 Full size
==============  ==========================================  ======================================
``isk_ring``    ``RINGS=4``, ``SLOTS=8``, about 35,500      8 rings of 16 slots, about 74,600
                cells as synthesized                        cells
``isk_mmul``    one ``isk_mmul_lane`` with ``WORD_W=8``,    four lanes of 64-bit words,
                ``CHUNK_WORDS=4``, ``MAX_WORDS=4``, about   ``CHUNK_WORDS=4``, ``MAX_WORDS=9``,
                48,700 cells and two macros as              about 511,000 cells each with
                synthesized, with long mode                 long mode
``isk_seq``     flat with ``SLOTS=4``                       16 job slots, about 154,000 cells
                (``PNR_SEQ_SLOTS=4``), about 63,800 cells   flat
                as synthesized
==============  ==========================================  ======================================

The ring's descriptor buffer and per-slot state outweigh its rings, and two
rings of 16 slots still synthesize to about 64,200 cells, so its slots are
halved and then its rings. The lane builds long mode only with four-word
chunks (``CHUNK_WORDS=4``), and at 16-bit words such a lane still
synthesizes to about 91,000 cells, so the reduced lane has 8-bit words and
multiplies 32 by 8 bits per step. Each half of its long-operand store is
then 96 rows of 32 bits, which the RAM wrapper's ASAP7 branch places in the
bottom rows of a ``fakeram7_256x32`` macro, leaving 160 rows unused.
``make test-mmul`` also runs one lane at the reduced parameters that it
reads from ``syn/pnr/config.mk``.

Up to ``rtl/`` tree 8e372444 the reduced lane had 16-bit words in one-word
chunks and so no long mode. The routed lane below is that one.

The sequencer is laid out as its top level with the sixteen jobs placed as
copies of one hardened ``isk_seq_job`` block (``PNR_BLOCKS_isk_seq``). A
hardened block is taken to global routing first, and its abstract is made
from that stage. A job's request and micro-op leave the block and are
arbitrated and selected in the sequencer before its grant and port
registers, so these outputs are due at 50% of the period. The grant and the
port hints come from sequencer registers and arrive at 10%. The block's
minimum input delay is 2% of the period, a register's clock-to-output time,
so the block pads its own inputs for its internal clock tree. The
sequencer's own input delays are taken from the clock at one of its
registers, so that once the clock is propagated they carry the tree's
latency, as the driving units' launch does.

Unit synthesis keeps every synchronous reset as the last gate in front of its
flop. Arrays are read as registers (``--no-implicit-memories``), so the reset
of each word is inferred as a synchronous reset, and
``syn/pnr/cells_sync_reset.v`` maps each synchronous reset or set to a library
AND2 or OR2 that ABC cannot merge with the flop's hold logic. Without this
mapping ABC can fold the reset into a gate that also reads the flop's own
output, and a netlist started from X keeps that flop at X through reset in
simulation although its logic is correct. In the ring this left six flops of
``sts_comp``, ``sts_fetch`` and ``sts_inflight`` at X.

Routed units
~~~~~~~~~~~~

The DMA's parts and the reduced ring were laid out on ``rtl/`` tree
301590f2, and the reduced lane on tree e3a6b531. Each layout ran through
detailed routing and the final report, and ``make pnr-report`` timed each
with extracted parasitics at both corners. Every net is routed, the router
reports no DRC violation, and no setup or hold slack is negative.

==================  ======  ===========  ==========  =====  ========
Unit or part        Corner  Setup slack  Hold slack  TNS    Power
==================  ======  ===========  ==========  =====  ========
``isk_dma_rd``      WC      +573.6 ps    +70.3 ps    0 ps   6.22 mW
``isk_dma_rd``      BC      +987.4 ps    +31.5 ps    0 ps   9.88 mW
``isk_dma_wr``      WC      +588.6 ps    +45.4 ps    0 ps   5.20 mW
``isk_dma_wr``      BC      +1,200.2 ps  +26.3 ps    0 ps   8.28 mW
``isk_dma_decode``  WC      +1,289.0 ps  +6.9 ps     0 ps   1.03 mW
``isk_dma_decode``  BC      +1,548.6 ps  +22.6 ps    0 ps   1.66 mW
``isk_dma_lrd``     WC      +726.0 ps    +93.5 ps    0 ps   8.14 mW
``isk_dma_lrd``     BC      +1,285.1 ps  +43.9 ps    0 ps   12.93 mW
``isk_dma_lwr``     WC      +679.5 ps    +86.5 ps    0 ps   6.58 mW
``isk_dma_lwr``     BC      +1,029.2 ps  +42.1 ps    0 ps   10.43 mW
``isk_ring``        WC      +544.8 ps    +69.9 ps    0 ps   7.98 mW
``isk_ring``        BC      +1,257.8 ps  +51.3 ps    0 ps   12.76 mW
``isk_mmul``        WC      +320.0 ps    +57.1 ps    0 ps   10.35 mW
``isk_mmul``        BC      +1,069.2 ps  +25.6 ps    0 ps   16.59 mW
==================  ======  ===========  ==========  =====  ========

==================  =======  ==========  =========  ==========  ===========  ======  ==========  ========
Unit or part        Cells    Fill, taps  Cell area  Core area   Utilization  Nets    Run time    Memory
==================  =======  ==========  =========  ==========  ===========  ======  ==========  ========
``isk_dma_rd``      34,596   41,699      4,771 um2  8,910 um2   53.5%        34,744  53 min      10.1 GiB
``isk_dma_wr``      18,360   19,783      2,371 um2  4,143 um2   57.2%        18,816  30 min      5.7 GiB
``isk_dma_decode``  3,786    3,908       472 um2    747 um2     63.2%        4,520   7 min       1.7 GiB
``isk_dma_lrd``     29,192   38,637      4,274 um2  7,953 um2   53.7%        29,172  61 min      8.8 GiB
``isk_dma_lwr``     28,960   37,078      4,344 um2  7,905 um2   54.9%        29,047  65 min      9.1 GiB
``isk_ring``        35,464   46,982      5,092 um2  9,686 um2   52.6%        36,220  57 min      10.4 GiB
``isk_mmul``        29,411   40,580      4,419 um2  8,602 um2   51.4%        29,340  41 min      9.0 GiB
==================  =======  ==========  =========  ==========  ===========  ======  ==========  ========

Nets are signal nets. Detailed routing took most of each run and all of its
peak memory. The DMA's parts and the ring ran with ``PNR_CORES=3`` (the
decoder with 2), the read and write engines side by side, and the lane with
``PNR_CORES=3``. The long load and store engines ran side by side with the
ring, and their routers were held stopped for 29 and 21 minutes while the
ring's router ran, which their run times above leave out. The five parts of
the DMA hold 114,894 cells as laid out, with the buffers that placement, the
clock tree and timing repair add, and the DMA synthesized whole holds
107,046.

On ``rtl/`` tree 301590f2 the DMA was first laid out whole and then as its
top level over its long engines hardened as blocks. Whole, ``make pnr
UNIT=isk_dma PNR_CORES=4`` synthesized it to 107,046 cells (14,866 um2) and
reached global routing with no overflow, +388.5 ps of worst setup slack and
+13.9 ps of worst hold slack with estimated parasitics. Its detailed routing
stopped with ``out of memory`` at 20% of the design, when the router
reached the 21,000,000 KiB that ``PNR_MEMORY_KB`` allows (20.7 GB
resident). With the two long engines hardened, the top level held 54,442
cells and the two blocks on a die of 251 by 251 um, which the blocks' area
set at 40% utilization. Over the blocks only M6 and M7 were free, and
global routing stopped on 57 overflowing edges until it was given every
track of those two layers. It then ended with no overflow, at +71.6 ps of
setup and +10.3 ps of hold slack, and detailed routing ran out of memory at
20.6 GB, 40% through its first pass. In the runs above the router's peak
memory grows with the core area, from 1.7 GiB at 747 um2 to 10.4 GiB at
9,686 um2, so the DMA is laid out part by part.

The lane's RTL has changed since tree e3a6b531, because long mode added its
hooks to the lane's issue, step and completion logic, so the lane's layout
above does not hold for tree 8e372444. On that tree ``make pnr UNIT=isk_mmul
PNR_CORES=2`` synthesized the reduced lane to 30,482 cells and reached
global routing with +173.0 ps of setup slack at WC, no total negative slack
and +22.3 ps of hold slack at BC, as the flow's global route report gives
them with estimated parasitics. Detailed routing was then stopped by the
kernel's out-of-memory killer at 7.2 GB resident, while the shared machine
was out of memory, so the lane has no routed result on this tree.

The lane with long mode (8-bit words in four-word chunks) has no routed
result either. On ``rtl/`` tree c3f46f03, which differs from 8e372444 only
in the RAM wrapper's ASAP7 branch, ``make pnr UNIT=isk_mmul PNR_CORES=3``
reached detailed routing. The figures it reached are these:

=================================  ==========================================
Figure                             Value
=================================  ==========================================
Cells as synthesized               48,680, two of them ``fakeram7_256x32``
Cells placed                       46,474 and 2 macros, besides 1,700 tap and
                                   end cells
Cell area                          7,379 um2, of it 702 um2 macros
Core area, utilization             14,475 um2, 51.0%
Global routing overflow            none
Setup slack at WC, TNS             +236.2 ps, 0 ps
Hold slack                         +22.4 ps, the worst of both corners
DRC violations, unrouted nets      not measured
=================================  ==========================================

The slacks are those of the flow's global route report, with parasitics
estimated from the global route. Detailed routing was stopped twice by the
kernel's out-of-memory killer while the shared machine was out of memory,
first at 8.7 GB resident and then at 13.4 GB, when its first pass had
reached 80% of the design with 9,982 violations still open. A third run
from global routing finished the router's first pass after 24 minutes with
16,487 violations open. Its second pass had reached 80% of the design with
6,021 violations open and 14.4 GB resident when it was stopped, because the
machine, shared with the test command, had run out of memory. The whole
layout of the lane without long mode peaked at 9.0 GiB, so this layout needs
a machine with about 16 GB free for the router alone.

Sequencer
~~~~~~~~~

``make pnr UNIT=isk_seq PNR_SEQ_SLOTS=4`` lays the sequencer out flat at four
job slots (the ``SLOTS`` parameter of ``isk_seq``) from the same config and
SDC, into ``build/pnr_isk_seq_reduced``. The ring still starts any of the 16
slots, so the reduced sequencer is a layout size only, and the gate-level
test below is the only simulation that runs it. On ``rtl/`` tree e3a6b531
it was routed with no DRC violation and no negative slack at either corner,
timed by ``make pnr-report`` with extracted parasitics:

======  ===========  ==========  =====  ========
Corner  Setup slack  Hold slack  TNS    Power
======  ===========  ==========  =====  ========
WC      +417.5 ps    +71.6 ps    0 ps   3.22 mW
BC      +1,353.5 ps  +49.3 ps    0 ps   4.98 mW
======  ===========  ==========  =====  ========

The layout holds 60,212 cells and 78,481 fill and tap cells, with a cell
area of 6,882 um2 in a core of 13,871 um2 (49.6%) and 60,927 signal nets.
The run took 2 h 42 min with ``PNR_CORES=4``, of which detailed routing took
135 minutes, and peaked at 18.9 GiB in detailed routing.

At the full 16 slots the sequencer is laid out as its top level with the
jobs placed as copies of one hardened ``isk_seq_job`` block
(``PNR_BLOCKS_isk_seq``). This layout has no routed result. On ``rtl/`` tree
9ffe350b the job block was routed with no DRC violation, +30.9 ps of setup
slack at WC and no hold violation, after the flow inserted its input hold
buffers inside the block. The top level ended the clock-tree stage at
-58.0 ps of setup (247 endpoints) with no hold violation. The worst path
runs from a MUL grant register through a block's ``grant`` to its
``issue_unit`` output (1,066 ps inside the block, whose unit bits had only
the default output budget) and through the AUX port's mask to its
``unit_ok`` register. Global routing then stopped with congestion
(GRT-0116) after 1 hour 42 minutes. Its overflow lay mostly on M6 and M7
(9,655 and 8,962 of 24,342 overflowing edges), the only layers above the
blocks, whose own routing stops at M5.

Gate-level tests
----------------

``make test-gate`` simulates each unit's routed netlist, or its synthesized
netlist where none is routed, in Icarus with the ASAP7 cell models from X
through reset. A unit with neither is first synthesized by
``make pnr-synth UNIT=<unit>``, and the sequencer is tested on its flat
netlist. After reset every valid must be low, every ready known and every
register with a reset value known, and the outputs must match the RTL's run
of the same testbench cycle for cycle wherever the RTL's value is known.

The sequencer's issue ports are compared on their payload only in cycles
where the port's valid is asserted (``--payload-under-valid``). While a port
is idle its payload is a pick of window fields that have no reset. The RTL's
``?:`` then gives the common value of equal inputs under an X select, while
the mapped gates give X. Every valid and ready is compared in every cycle.

When you set ``PNR_SEQ_SLOTS`` (``make test-gate-isk_seq PNR_SEQ_SLOTS=4``),
the sequencer is tested on the netlist in ``build/pnr_isk_seq_reduced`` and
the RTL run is built at the same slot count. The testbench then starts and kills
jobs on those slots only, and the kill mask bits of the other slots stay
zero. The run is four times as long (16,000 cycles), so that each unit
still takes some hundreds of micro-ops. On the routed four-slot netlist the
ports took 4,136 MUL and 5,462 ALU micro-ops, and 1,417, 1,155, 357 and 696
on the AUX units of the DMA, the context store, the precompute unit and the
scalar unit.

When you set ``PNR_LANE_REDUCED=1`` (``make test-gate-isk_mmul_lane
PNR_LANE_REDUCED=1``), the lane is tested on the netlist of the multiplier's
layout in ``build/pnr_isk_mmul_reduced``, and the testbench and the RTL run
are built at the layout's sizes, which the target reads from
``syn/pnr/config.mk``. A missing netlist is first synthesized by
``make pnr-synth UNIT=isk_mmul``, which writes the lane as its layout does.
The lane's testbench issues products of one to ``MAX_WORDS`` words on 16
contexts and fails when fewer than 100 complete. A lane of four-word chunks,
the reduced one among them, also runs two long jobs on each long context
over 4,000 cycles, and the testbench checks their products, moved-out
values and flags against its own Montgomery model (``doc/test_plan.rst``).

The rows of ``isk_dma``, ``isk_ring`` and the flat ``isk_seq`` ran on
``rtl/`` tree 301590f2, with the testbenches driving the long-mode ports.
The four-slot ``isk_seq`` row ran on tree 8e372444 and the lane's rows on
tree e3a6b531 unless the text below names another. The DMA is laid out
part by part, so its test takes the whole DMA's netlist of ``make pnr-synth
UNIT=isk_dma``, which holds the long load and store engines and their
staging RAMs in flops at 16 rows. The DMA's testbench
(``doc/test_plan.rst``) runs a long load, three long stores beside element
stores and write responses late enough that the four outstanding writes are
reached. A routed netlist is the final netlist of ``make pnr``, and a
synthesized one that of ``make pnr-synth``. On a shared machine the ring
took 2.5 minutes to synthesize, the DMA 2.7, the four-slot sequencer 4 and
the flat sequencer 21. The full-size lane took 15 minutes to synthesize on
tree e3a6b531.

=================  ===========  =======  ========================================
Unit               Netlist      Cells    Result
=================  ===========  =======  ========================================
``isk_dma``        synthesized  107,046  passes: 1,717 reset bits known,
                                         762,538 known RTL output bits over 800
                                         cycles match, one long load, three
                                         long stores (6 bursts)
``isk_ring``       synthesized  74,765   passes: 1,363 reset bits known,
                                         411,124 known RTL output bits over 500
                                         cycles match, long slots at most 2
``isk_seq`` flat   synthesized  173,558  passes: 4,528 reset bits known,
                                         493,235 known RTL output bits over
                                         4,000 cycles match, 1,536 long
                                         micro-ops
``isk_seq``,       synthesized  66,212   passes: 1,040 reset bits known,
four slots                               1,075,534 known RTL output bits over
                                         16,000 cycles match, 1,650 long
                                         micro-ops
``isk_mmul_lane``  synthesized  292,664  passes: 134 reset bits known, 873,266
                                         known RTL output bits over 3,000 cycles
                                         match, 105 micro-ops of 1 to 9 words
``isk_mmul_lane``  routed       29,411   passes: 134 reset bits known, 166,391
reduced                                  known RTL output bits over 3,000 cycles
                                         match, 152 micro-ops of 1 to 4 words
``isk_mmul_lane``  synthesized  48,680   passes: 367 reset bits known, 357,507
reduced, long                            known RTL output bits over 4,000 cycles
mode                                     match, 521 micro-ops of 1 to 4 words,
                                         52 long micro-ops
=================  ===========  =======  ========================================

The synthesized netlist of the reduced lane (30,669 cells) passes with the
same counts.

The first two lane rows predate long mode. The lane's file list now holds
the long-mode files and models of the ``fakeram7_64x256`` and
``fakeram7_256x32`` macros (``dv/macros/``), which ``make test-key-macros``
also compiles. The models give the row's old value on a write cycle.

The last row ran on ``rtl/`` tree c3f46f03 with ``make
test-gate-isk_mmul_lane PNR_LANE_REDUCED=1``, on the synthesized netlist of
the long-mode layout run above, because that run has no routed netlist. The
lane had 8-bit words in four-word chunks. Its 52 long micro-ops held 12 long
products, and the 12 values moved out (72 words) and the 16 flag results
matched the testbench's model. Six reset registers of the RTL have no flop
of their own name in this netlist (``a2_long_reg``, ``a3_long_reg``,
``a4_long_reg``, ``s1_long_reg``, ``s2_long_reg`` and ``rd_owner_reg``).
Synthesis merged four of them with registers of the same logic, whose flops
are checked: ``a2_long_reg``, ``s2_long_reg`` and ``s1_long_reg`` with
``info_valid_reg[1]`` to ``[3]`` of the long unit and ``rd_owner_reg`` with
its ``rsp_ctx_reg[0]``. The netlist keeps no wire named ``a3_long_reg`` or
``a4_long_reg``, so those two are not checked after reset. The whole target
took under two minutes.

On ``rtl/`` tree 8e372444, ``make pnr-synth
UNIT=isk_mmul_lane`` wrote the full lane with long mode as 511,410 cells and
four ``fakeram7_64x256`` macros. ``make test-gate-isk_mmul_lane`` has not
run to the end on that tree. Its RTL simulation, started alone with the
target's commands, reached cycle 2,651 of 4,000 before a 50-minute limit on
a loaded machine, and the 52 long micro-ops done by then showed no
difference from the testbench's model. The full lane's netlist has not been
simulated, so the full lane has no gate-level result with long mode.

The four-slot sequencer has not been routed on tree 8e372444, so its row is
the synthesized netlist.

``make test-gate-isk_seq`` drives 4,000 cycles of traffic that keeps every
issue port taking micro-ops, with MODEXP jobs among the starts. On the flat
netlist the ports took 2,977 MUL micro-ops (1,536 of them long, among them
39 LBIND and 28 LMVO) and 1,796 ALU micro-ops, and 670, 410, 154 and 560 on
the AUX units of the DMA, the context store, the precompute unit and the
scalar unit. The key unit takes none, because the netlist is build V's. The
long micro-ops went to both long contexts of every lane, and 40 of 46
MODEXPs were done, 28 with OK. The sequencer's ``ctx_form`` input stays at
the short Weierstrass form in this testbench. The ring's testbench holds a long ring at
``LONG_LIMIT`` 1 and 2 and lowers the limit below ``LONG_USED``.

``make test-gate-top`` builds the build V top-level testbench with the
synthesized netlist of ``isk_dma``, ``isk_ring`` or the flat ``isk_seq`` in
place of its RTL and runs ``verify.1.0`` on it after the same run on the RTL.
On ``rtl/`` tree 301590f2 it passed for all three, each run checking 35
jobs in the cycles of the RTL run. The flat sequencer's run took 13 minutes
and peaked at 4.2 GB. The test plan describes the conversion, the
checkers left out and the run times. Verilator's two-state simulation cannot
show unknowns, which ``make test-gate`` checks. The lane has not been run
this way.
