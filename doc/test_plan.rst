Test plan
=========

You run every test below with ``make test``; each prints its progress and a
final line of passed and failed checks. Expected values come from the
OpenSSL reference functions in ``dv/model`` or from independent models in
the testbenches, never from the design. Every unit checker in ``dv/chk`` is
bound in its unit test and again in the top-level runs. A checker looks back
only on values sampled after the last reset edge, however short the reset,
so its history registers are cleared by reset or marked live only after it.

Unit tests
----------

=============  ================================================================
Target         What it checks
=============  ================================================================
test-mmul      Montgomery products at every modulus width from 160 to 521 bits
               and for the named curves' p and n, against OpenSSL; results
               below the modulus; steps per product; interleaving from many
               jobs with operand-memory backpressure; a context reload with a
               new load generation; adjacent destinations; a lone product
               after a drained pool takes lane 0, fetches its modulus once
               and reaches its first step in the same cycles every time; one
               lane at the layout's reduced parameters (below)
test-mmul-gen  a context reloaded until its load generation wraps while the
               reduced lane keeps running (below)
test-alu       every ALU operation and its flags at every word count
test-opm       20 random requesters: nothing lost, duplicated or reordered,
               read-after-write data, bounded waits, scoreboard events; the
               write and read round-robin orders restart after an idle cycle
test-seq       hazards (two readers then a writer, a held operand read),
               flag and digit-stream waits, index modes including a digit
               read behind an older index user, kill and drain, start
               rejects and context races, FORM at start for a W-only and an
               EdDSA-only opcode on contexts of each form, the FORM flags
               on ``load_begin``, issue rate, bounded grants, and
               five named cases. "Form branches" runs BRX ``form_e``,
               ``form_m`` (negated) and ``derive`` in jobs on contexts of
               forms W, E and M with DERIVE clear and set, and in CTX_LOADs
               of FORM 0 to 3 on a context of form E, so that a load follows
               its flags and other jobs their context; each condition must
               branch both ways. Every PRE of every job, MODEXP's LCHK
               included, must carry the job's form in imm[5:4] and its
               random cofactor in imm[15:8], and the PRE HN, HASSE pair
               checks that a reader of h n waits for HN. "One job on two ports" checks program
               order and exactly-once issue of a job's independent MUL, ALU
               and AUX micro-ops, alone and among other jobs, and counts
               its issues on two ports in consecutive cycles. "Unit busy
               when its micro-op is presented" drops each unit's ready in
               that cycle for 1 to 20 cycles and checks that the micro-op
               stays unchanged, is taken once and that the other AUX units
               are served while the unit is busy. "Kill in the cycle of a
               grant" kills a job 2 cycles before to 3 cycles after one of
               its micro-ops is presented on each port, in a scenario
               replayed from reset against a reference run, then runs a
               new job in the slot. "Sixteen jobs on one port" runs long
               runs of MMUL and of ALU micro-ops and checks how many other
               jobs' issues a ready job waits behind. In the long products
               program an LMVO becomes ready while a short product of its
               job is on the lanes, and must wait until it completes. Both
               halves run SELs whose A or B operand is the result of an
               MMUL, MADD, LOAD or SEL still in flight, with the pick in
               imm[8]. Only the build F half runs SELs on an index or flag
               condition (sources 1 and 2), because the build V sequencer
               issues those with their condition unresolved (see the README's
               known issues)
test-scal      wNAF and fixed-window recoding, digest truncation for 20- to
               80-byte digests, r and s range checks; in build F, killed RND
               and SCAL BLIND micro-ops with entropy stopped (running, waiting
               for lambda, and queued behind one that still waits) complete
               once with ABORTED and take no entropy word, and a one-cycle
               reset at ten points of a BLIND's multiplier feed, each followed
               at once by a BLIND whose digit stream is checked against the
               reference model
test-pre       m', R mod m, bit length and rejections for every width;
               FORMCHK for forms 0 to 3, h of 0, 1, 8 and 255 and p = 1 and
               3 mod 4; HN for h of 0 to 255 and n of 160 to 522 bits; HASSE
               on curve25519 and curve448 with their own and wrong cofactors,
               on hn at floor(2 sqrt(p)) - 2 to + 2 from p + 1 on both sides,
               on n at 2^((bitlen(p) + 4) / 2) - 3 to + 3 and above five
               words, and on random p, n and hn, against OpenSSL BIGNUM
test-sha       SHA-512 and the polynomial hash of the HASH micro-op against
               OpenSSL and a C model, with stalls, bus errors, kills and
               sixteen waiting slots (below)
test-ctx       context states, reference counts, invalidation, CLD and CST;
               the form and EdDSA mark of random loads with random FORM
               flags and p writes (255 bits or not, p = 5 mod 8 or not),
               zero while the context is not VALID
test-dma       loads and stores of every length and alignment, digests,
               descriptor fetch, completion writes, SLVERR and DECERR, the
               burst and response of every failing transfer, and loads and
               stores that cross a 4 KB boundary from every offset up to 96
               bytes before it, where every AR and AW must start at the next
               beat and run to the end of the operand, 16 beats or the page
               end, whichever comes first. It runs in build F and build V. The
               long load staging RAMs, read from the behavioral RAM model,
               must be zero in build F after each long load, after reset
               and after a zeroize on an idle engine (both stuffed with random
               rows before), and after zeroize pulses during queued long
               loads, which must still arrive whole and in order. Build V
               must show the residue instead. Little-endian loads of every
               kind and part at lengths 0 to 65,535 and every alignment,
               little-endian stores of 20 to 66 bytes, bus errors on both,
               and loads with ``EXACT`` one and two bytes either side of
               the exact length on either modulus, the Ed25519 operands
               among them, are checked against the testbench's own byte
               model. Long stores, element stores and completion records
               run side by side with every write response 60 to 260 cycles
               late, and no AW may be taken while 4 writes are
               outstanding. While the clock is low, inputs that carry no
               transfer are changed, and no AXI output may move before the
               next edge
test-ring      ring order and exactly-once completion, the CTX_LOAD fence,
               aborts with slow descriptor reads, priority and weights,
               descriptor and completion errors, the error record of every
               completion; the start port's fields, cofactor byte included,
               match the descriptor. ``FETCH`` must equal the count of
               granted descriptors in every cycle, and a stop or abort 2 to
               9 cycles after a ring is enabled must end the grants after
               its own cycle, with at most two descriptors accepted after
               the ``FETCH`` read at its edge
test-regs      reset values, access semantics, clamps, interrupts,
               coalescing by count, timeout and both, an acknowledgement
               racing a completion, settings changed while pending, the
               prescaler, the error log (push and pop in one cycle, full
               log, overflow, empty pop, clear), the lost count up to 65,535
               and through 131,079 more losses, a POP and a CLEAR of a
               saturated log, and a loss in the cycle before, of and after a
               CLEAR of the saturated count, placed by the s_axil handshake,
               the key registers of both builds, reset in mid-activity and an
               access in the first cycle after reset. Reads of the ring
               registers, ``COAL_TICK`` and ``LONG_LIMIT`` after writing
               them, of ``IRQ``, ``PENDING`` and ``IRQ_STATUS`` after an
               acknowledgement, of every ERR register after a POP and of
               ``ERR_STATUS`` after a CLEAR are accepted at the edge that
               takes the write, at the next edge (both must return the value
               before the write) and at the second edge (the value after it).
               Every command to the ring, context and key units must be high
               in the cycle that begins at the edge that takes its write, and
               ``CTRL``, ``STATUS``, ``FETCH``, ``COMP``, ``CTX_STATE``,
               ``KEY_VALID`` and ``KEY_STATUS`` must show it from the second
               edge
test-key       the key store alone: messages, KLD, KST, SCRUB and zeroize,
               with a zeroize pulse swept against the header of a message
               (8 cycles before to 4 after), against its last word (6
               before to 4 after) and against a commit that waits for a
               SCRUB. Only a message written wholly after the pulse may be
               kept, ``s_key_ready`` must stay low from the cycle after the
               pulse until the walker ends, and no valid bit may be set
               while the walker is pending
test-ucode     the microcode on an instruction-level model: the assembler's
               syntax for forms, LE and EXACT loads and stores, FORMCHK, HN,
               HASSE and the form branches, the entry table's form masks
               against the operations-by-form table, and scratch programs
               for LE and EXACT loads, the PRE checks on curve25519,
               curve448 and P-256 values, FORM at job start and the EdDSA
               context; context loads
               with the G table checked, verifications including forged and
               degenerate cases, raw field and point commands; raw point
               commands on curves of even order over each named prime (a = 0,
               -3 and random, b = -x0^3 - a x0) with the point T = (x0, 0) of
               order two, Q + T, 2T, T + T, k T and k (Q + T) for even and odd
               k, and s P + t Q mixes of them; the E and M programs on the
               named curves and, for E, on every E curve of
               ``dv/tests/cases/curves_em.txt``
=============  ================================================================

Reduced multiplier lane
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` lays out ``isk_mmul_lane`` with 8-bit words, four words per
chunk and moduli of up to four words, so R is 2^(8 nw) and the lane builds
long mode. ``make test-mmul`` builds the lane alone with the parameters it
reads from ``syn/pnr/config.mk``, and the build fails when that file gives
none. The testbench answers a modulus fetch
two cycles after its grant and an operand read ``ISK_OPM_RD_LAT`` cycles after
its grant, and it drives random values on both data buses in every other
cycle. It computes each expected product without the design, as a b mod m
halved modulo m 8 nw times, and derives m' by Newton steps. It drives no long
micro-op. Long micro-ops run on this lane in ``make test-gate-isk_mmul_lane
PNR_LANE_REDUCED=1`` (below).

The test runs these phases in order:

- one product on an idle lane at each word count, with its latencies printed,
- at each word count from 1 to 4, 1,000 products back to back and then 1,000
  with random gaps, with the read, write and modulus ports ready in 60%, 70%
  and 50% of cycles,
- twelve rounds of 500 products over contexts of mixed word counts and random
  readiness, in which every 20th product is followed by a reload of a random
  context that has no product in flight, with new moduli and a new load
  generation.

Products are spread over 16 slots, each bound to a random context and modulus
select, so products of different jobs and word counts interleave. Moduli are
odd and include 2^(8 nw) - 1, 2^(8 (nw - 1)) + 1 and moduli with the top bit
set. Operands include 0, 1 and m - 1, and every source register holds random
words above nw. A product passes when each beat of its destination is written
exactly once, its value equals the model's and is below m, and its slot
completes once after the final write. Each phase ends when every product has
completed, and the lane must have stepped exactly 2 nw ceil(nw / CHUNK_WORDS)
times per product.

The lane run of ``make test-mmul`` on seed 1 checked the following on
``rtl/`` tree c3f46f03. It simulated 83,329 cycles in about 0.3 s.

==========  ========  ========================================================
nw          Products  Steps in cycles while fed back to back
==========  ========  ========================================================
1           2,712     50.0%
2           3,506     99.6%
3           3,903     99.8%
4           3,883     99.8%
==========  ========  ========================================================

At one word a product has two operand beats and two steps. The lane loads an
operand beat every two cycles, so such products fill half of the step cycles.
The specification's widths start at three 64-bit words, where the loads keep
up.

``make test-mmul-gen`` runs the same lane build in another mode. In each
of twelve rounds a product on context 1 runs between two four-word products
on context 0. While those still run, context 1 is reloaded 16 times, one
generation per cycle, so its 4-bit load generation returns to the value the
lane cached with its modulus. A product on context 1 follows, 0 to 11 cycles
after the reloads, and must use the new modulus. The lane drops a cached
modulus in the first cycle in which its context's generation differs from
the tag, so the wrap is harmless as long as each generation is seen for a
cycle. In the engine ``isk_ctx`` holds a generation for a whole CTX_LOAD.

Operand memory model
~~~~~~~~~~~~~~~~~~~~

``test-ctx``, ``test-pre`` and ``test-scal`` connect their unit's operand
memory ports to one model, ``isk_opm_model`` in
``dv/unit/common/isk_opm_model.sv``. It holds the 32 registers of each of the
16 slots. Each ready bit is drawn afresh every cycle, high with the chance
set below and independent of valid, and an accepted read beat returns on the
response bus exactly ``ISK_OPM_RD_LAT`` (3) cycles after its grant cycle. A
write beat updates its register in the grant cycle. The tests place operands
and read results through the model's helper functions.

==================  ======================  ===================================
Setting             Default                 Meaning
==================  ======================  ===================================
``READY_PCT``       60 (``test-ctx``),      chance in percent that each ready
                    70 (``test-pre``,       bit is high in a cycle
                    ``test-scal``)
``+ready=N``        ``READY_PCT``           the same chance, set at run time
``RD_LATENCY``      ``ISK_OPM_RD_LAT``      cycles from the grant to the read
                                            response
==================  ======================  ===================================

==================  ===========================================================
Helper              Use
==================  ===========================================================
``preload``         writes a whole register of a slot
``read_back``       returns a whole register of a slot
``set_ready``       changes the ready chance (``test-scal`` sets 100 for its
                    cycle counts)
``final_writes``    counts the accepted write beats with ``final`` set
==================  ===========================================================

The model's assertions check that a request is held until it is taken, that
no beat above 2 is addressed, and that every granted read, and nothing else,
is answered at the fixed latency. The three tests count their checks and print
their final line through ``dv/unit/common/isk_unit_pkg.sv``.

SHA-512 unit
~~~~~~~~~~~~

``make test-sha`` drives ``isk_sha`` alone, with the operand memory model, a
stream driver in the place of ``isk_dma`` and the checker ``isk_sha_chk``
bound. Expected digests come from OpenSSL's SHA-512 through ``EVP`` over DPI
(``dv/unit/sha/isk_sha_ref.c``). Expected polynomial hashes come from a C
model in the same file, written from the definition in the microarchitecture
guide. The model multiplies one bit of K at a time, while the unit
multiplies 16 bits of the operand at a time. Every field register, key and
stream byte is random, and the destination registers hold random values
first, so that a HASH that must not write is caught.

The stream driver fills the bytes above the count of the last word, and the
count of every other word, with random values, which the unit must ignore.
It pauses between words with a set probability, and the unit's backpressure
stalls it further. The operand memory model grants a random share of
requests, and the stream request waits a random number of cycles.

======================  =======================================================
Case                    What is checked
======================  =======================================================
fields alone            every field count from 0 to 7 at each length,
                        h = SHA-512(seed), and the curve tag over seven
                        72-byte fields
padding edges           streams of 111, 112, 127, 128, 239 and 240 bytes, and
                        32 + abs(M) and 64 + abs(M) for abs(M) of 0, 15, 16,
                        31, 32, 47, 48, 63, 64, 79, 80, 95 and 96, each also
                        plus 128
every length            each total from 0 to 300 bytes, as a stream alone and
                        again split into random fields and a stream
random                  60 HASHes of up to 7 fields and 3,000 stream bytes
                        under random stalls
long message            65,535 bytes with the stream always valid and the
                        memory always ready; prints the bytes per cycle and
                        fails below 0.6 or above 170 cycles per block
bus error               an error word at words 20 to 23 of a 300-byte stream,
                        in its second block: BUS_ERROR and no register
                        written, then a clean HASH on the same and on another
                        slot
kill while hashing      ring aborts and another unit's failing completion at
                        twelve points from the key read to the last blocks:
                        ABORTED, or OK when the HASH ended first, then a clean
                        HASH in the slot
sixteen slots waiting   HASHes from all sixteen slots in random order, two
                        killed while waiting and one killed in the cycle of its
                        issue: completions in issue order, the killed ones
                        ABORTED and the others checked
reserved codes          FLEN 3 and POLY without STREAM give BAD_OPCODE and
                        write nothing
======================  =======================================================

``isk_sha_chk`` asserts that operand memory requests and the stream request
are held until taken, and that the unit reads, writes, streams and completes
only for the HASH it serves. It asserts that the whole datapath is zero
whenever the unit is idle and that ``m_wr_data`` is zero without a write.
For the queue it asserts that no slot has two HASHes waiting or running,
that every HASH leaves the queue oldest first, that an idle unit with a
waiting HASH starts it, and that no HASH is passed by 16 others while it
waits.

Top-level tests
---------------

``test-top`` runs the class-based testbench on fixed seeds against
``isk_top_v`` with curves up to 256 bits. ``test-top-long`` runs the same
tests on the wider curves. The tests are ``reg_reset``, ``reg_access``,
``reset_first_cycle``, ``ctx_load``, ``verify``, ``ring_order``,
``ring_wrap``, ``ctx_inval``, ``ctx_fence``, ``ctx_reload_traffic``,
``ctx_reload_busy``, ``abort``, ``abort_desc_read``, ``desc_error``,
``bus_error``, ``ctx_load_killed``, ``field_raw``, ``even_order``,
``even_order_verify``, ``reset_traffic``, ``reset_short``, ``write_limit``,
``comb_paths``, ``random`` and the MODEXP tests below. A result checker bound in the core recomputes every multiplier and ALU result from the operands at issue
and checks every digit the scalar unit returns. A run fails when the checker
reports an error, even when the test itself passed.

A progress watchdog runs beside every test. When jobs are pending on any ring
and no completion record has been checked for the hang limit (300,000
cycles, raised by the tests of wide curves and keyed jobs and by
``+HANG_CYCLES=N``), the run fails whatever the test waits on, and it prints
the pending jobs of each ring (index and opcode), the ring registers read
over s_axil, and the engine's ring pointers, job slots, bus and scalar unit
queues and coalescing state. The simulators of ``test-top`` and
``test-top-f`` read the engine state through hierarchical references built
in with ``ISK_HANG_PROBE``. A run that reaches its cycle limit fails as well.

``make test-top-seeds SEEDS="2001 2002"`` runs the build V random mix once on
each seed you list, and ``make test-top-seeds-f SEEDS="..."`` runs build F's
keyed random mix (``keyed_random``) in the same way, ``JOBS`` at a time. Each
run prints its seed as it starts and its result and time as it ends. Curves
are limited to ``SEEDS_BITS`` bits (256 unless you set it), and the target
fails when any run fails, even one listed in ``dv/known_failures.txt``. Pick
seeds that no run list uses, so that each run draws new traffic. A seed that
fails is added to its build's list of 256-bit long runs (``TOP_EXTRA_RUNS``
or ``TOP_F_EXTRA_RUNS``), and ``dv/known_failures.txt`` lists it under that
build (V or F) with its failure as the reason. An entry there forgives its
run in the build it names and in no other.

``ring_wrap`` sets ring 3 to 4,096 descriptors, loads secp160r1 and
submits 4,160 FADD and FSUB jobs, so that the ring fills, its last index
completes and the indices wrap. Each record is checked against the model as
it is collected, and the test ends by checking that COMP has its wrap bit
set at index 65.

``write_limit`` holds each write response back 60 to 260 cycles after the
burst's last beat. A long ring runs MODEXPs of 1,025, 1,026 to 2,048, 2,049
to 4,095 and 4,096 bits with exponents of 2 to 5 bits, two of them with
results across a 4 KB page, while two other rings keep submitting FADD and
FSUB jobs on secp160r1, a quarter of them with results across a page, until
the MODEXPs are done. The memory model fails the run when a fifth write is
outstanding (from its AW until its B), and every result is checked against
the model.

``comb_paths`` checks that no output of the top follows an input within a
cycle. While traffic runs (a CTX_LOAD of secp160r1, a 1,025-bit MODEXP on a
long ring, field, point, VERIFY and KEY_CHECK jobs on two rings with
interrupts in use, and in build F two ``s_key`` messages), the test changes
every ``m_axi`` and ``s_axil`` input in turn, and in build F every ``s_key``
and ``s_rng`` input, 0.1 to 0.6 ns after each rising edge while ``clk`` is
high. On alternate cycles it inverts the whole input or one random bit. It
waits 10 ps, compares every output with its value before the change,
restores the input and checks that every output returns. The input is back
before the falling edge, and the memory model, monitors and checkers sample
only at rising edges, so the design's behaviour is unchanged. ``rst_n`` is
left out, and ``s_key_ready`` and ``s_rng_ready`` may follow their own valid,
as the interface specification allows. Each pair of input and output seen
to follow fails the run once, and the test prints how often each was seen.

``reset_short`` holds ``rst_n`` low for 1, 2 or 3 cycles from power-up (part
0, 1 or 2; ``+RESET_CYCLES=N`` sets the first reset of any test, 10 by
default), then reads ``ID``, writes and reads ``IRQ_EN``, loads secp160r1 and
runs one FMUL. With the same reset length it then resets in mid-traffic
(PMUL, FMUL, VERIFY and FADD on two rings) and during a CTX_LOAD, checks the
context, interrupt and ring registers after each reset, and ends with a
load and traffic whose every result is checked against the model.

``ctx_reload_busy`` loads secp256k1 into context 2 and P-256 into context 3.
In each of two rounds it queues 8 verifies on context 2 on ring 0 and waits
for CTX_BUSY bit 2, then submits on ring 1 a CTX_LOAD of context 3 with the
other curve, followed by a VERIFY, a KEY_CHECK and an FMUL on context 3. The
load must complete with OK, because context 3 is VALID and no job holds it.
The test fails when it does not see context 3 LOADING in CTX_STATE with bit
2 of CTX_BUSY still set, since the load would then not have begun while
another context was held.

``even_order`` loads three curves of even order (a = 0, -3 and random) over
each of secp160r1's, secp224r1's, secp256k1's and P-256's primes, one prime
per part, and runs PADD, PDBL, PMUL and PMUL2 with P = Q = T, with P = kG + T
and Q = T, and with P = T and Q = kG + T, where T has order two. The
reference model computes the results on a group with no order set. The n
of these curves is a random odd number of p's length, so it is not the
order of G, and they serve the raw point commands only.

``even_order_verify`` runs VERIFY, KEY_CHECK, DECOMPRESS, PCHECK and PDBL on
curves of even order whose G has order n, one curve per part, over the
primes of P-256 (n of 228 bits, 2^4 27107361 n points), brainpoolP256r1 (n
of 164 bits, p + 1 points) and secp192k1 (n of 184 bits, p + 1 points). The
model keeps each curve's number of points N and its prime factor n as
constants. For brainpoolP256r1 and secp192k1 the curve is y^2 = x^3 + a x,
which has p + 1 points for p = 3 mod 4. For P-256 its j-invariant is a root
of the class polynomial of discriminant -15 mod p, and its twists have
p + 1 - t and p + 1 + t points, with t from Cornacchia's algorithm on
4p = t^2 + 15 v^2. At run time the model draws a random twist (random a, or
a w^2 and b w^3 for a random w), keeps one whose random points N takes to
infinity, and takes G as a random point times N / n. The model's self-check (``make top-model``) checks in
OpenSSL that n is prime and has at least 160 bits, that G has order n and
that the group order is not certainly n by the bound of the interface
specification, and that every named curve meets that bound.

For each curve the test takes Q = T + d G, where T has order 1, 2 or 4 and
d is random or zero, so that Q has order 2, 4, n, 2n or 4n. A valid
signature for such a Q comes from random u1 and u2 with r = x(u1 G + u2 Q)
mod n, s = r / u2 and e = u1 s, with e placed in a digest of n's length.
Where n has at most 10 bits fewer than p (secp192k1's curve), the test also
draws a valid signature whose x(u1 G + u2 Q) is below n, so that r is x
itself. It flips a bit of r, and puts u1 G + u2 Q at infinity with u2 a
multiple of T's order and u1 = -u2 d. Every outcome is predicted by the
model with OpenSSL's point functions, and the self-check compares each
VERIFY prediction with ``ECDSA_do_verify``. DECOMPRESS takes x of each Q
with both root choices. The test ends with the ECDSA operands of the usual
generator on the same curve.

Modular exponentiation
~~~~~~~~~~~~~~~~~~~~~~

The MODEXP tests run in both builds. The reference model predicts each job
with OpenSSL's ``BN_mod_exp`` and ``BN_mod_exp_mont_consttime`` and stops
the run when the two disagree. Build V compares the result with the first
and build F with the second. The model applies the checks of the interface
specification in order (a nonzero byte above the low 512 bytes of any
operand, then an even m or one below 3, then b not below m), and a valid job
writes ``ceil(bitlen(m)/8)`` bytes. Operands are placed at random byte
addresses, and now and then across a 4 KB boundary. Every MODEXP carries a
random ``ctx``, ``key`` and ``flags`` field. In build F every exponent of a
job that completes with OK is added to the secret search of the
testbench, which fails the run when any 8 consecutive bytes of it appear in
an ``m_axi`` write beat. Exponent words with fewer than 12 or more than 52
ones are left out of the search, as for keys.

``+MODEXP_FULL_BITS=N`` (1,024 unless set) is the widest modulus that gets
an exponent of its own length. Wider moduli get an exponent of 17 to 40
bits. ``test-top-long`` and ``test-top-long-f`` set it to 4,096.

=======================  =====================================================
Test                     What it checks
=======================  =====================================================
``modexp_sizes``         moduli of every word count, 16 word counts per part
                         (part 0: 1 to 16 words, part 3: 49 to 64), each at
                         a whole number of words and at a length that is not
                         one (1,024 and 1,025 bits among them), and at every
                         fourth word count an exponent of all ones for back
                         to back squarings; the jobs go to two long rings
                         and a normal ring
``modexp_values``        at 2 to 63, 64, 65, 127 and 521 bits (part 0), 1,024
                         bits (part 1) and 1,025 bits (part 2): b = 0, 1 and
                         m - 1; e = 0 as one byte and as several, an empty e,
                         e = 1 and 2, e longer than m; m of all ones; leading
                         zero bytes on each operand and on all three beyond
                         512 bytes; m even, 1, 0 and empty; b = m and b
                         above m; an even m with b above m (MODULUS); a
                         nonzero byte above 4,096 bits in each operand and in
                         e beside an even m (RANGE); ``ctx`` naming a VALID
                         and an INVALID context; every operand and the
                         result across a 4 KB boundary. It checks that
                         ``CTX_BUSY`` stays clear and ``CTX_STATE``
                         unchanged, and compares the error log with the
                         register model
``modexp_bus_error``     SLVERR and DECERR on a byte of m, b and e and on the
                         result write (DECERR on the second burst of a
                         result across a 4 KB boundary), between two good
                         MODEXPs; a failed record write of a MODEXP that
                         ends with MODULUS, whose log record has
                         ``STATUS_HI`` set; MODEXPs after them
``modexp_abort``         an abort of a long ring with 12 MODEXPs of 1,024
                         bits (2,048 in the long runs) running and waiting
                         under ``LONG_LIMIT`` 12, then MODEXPs on another
                         ring and the held jobs of the aborted one
``modexp_reset``         a reset while 16 MODEXPs run and wait on a long and
                         a normal ring, the reset values (``LONG_LIMIT`` 4,
                         ``LONG_USED`` 0), then MODEXPs and verifies
``modexp_mix``           three rounds, one per part, of 10 MODEXPs on a long
                         ring, 12 verifies on a high ring, CTX_LOADs of the
                         contexts that the MODEXPs name (each must end with
                         OK), and raw commands mixed with small MODEXPs
``modexp_limit``         ``LONG_LIMIT`` 1, 2, 3 and 4 (parts 0 to 3) with 30
                         MODEXPs of up to 512 bits on three long rings and 12
                         verifies on a normal ring; ``LONG_USED`` sampled
                         every 50 to 400 cycles must stay at or below the
                         limit and reach it; then (part 4) the limit lowered
                         from 6 to 2, after which ``LONG_USED`` may not rise
                         until it is below 2
``modexp_ct``            build F, one job in flight, in-order bus with no
                         stall: a 512-byte exponent, the same exponent as
                         520 bytes, other m, b and e of the same lengths, and
                         e = 1 as 512 bytes with b = 1, at m of one and two
                         words. The cycles from the last operand read beat
                         to the first result write must be equal, and the
                         cycles from descriptor fetch to record write must
                         be equal for equal operand lengths
``modexp_pieces``        a 2,112-bit m, so 3-bit windows, with a 49-byte
                         exponent whose 131 digits span two LWIN pieces and
                         whose top piece is zero (``make coverage`` only)
``modexp_long_verify``   four MODEXPs of 4,096 bits with full exponents on a
                         long ring beside batches of 8 verifies that run
                         until the MODEXPs are done (long run)
``modexp_long_rings``    sixteen MODEXPs of 4,096 bits with full exponents on
                         four long rings beside batches of 8 verifies on a
                         normal ring; ``LONG_USED`` stays at or below 4, and
                         every batch of verifies completes within 2,000,000
                         cycles (long run)
=======================  =====================================================

The random mixes of both builds (``random`` and ``keyed_random``) draw
MODEXPs of up to 256 bits with exponents of up to 64 bits, mostly valid and
now and then with one of the faults above, and the build V mix sets about
a quarter of its rings ``LONG``.

The bus-timing part of the constant-time rule cannot be held to one count
across exponent lengths, because a 520-byte exponent takes more read beats
than a 512-byte one. ``modexp_ct`` therefore compares the compute time
between the operand reads and the result write for those two, and the whole
job only where the operand lengths match.

Edwards and Montgomery forms
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model computes every E and M result on an isomorphic short
Weierstrass curve with OpenSSL's ``EC_POINT`` functions and explicit curve
parameters, so it shares no formula with the engine. A point (x, y) of E
goes to the Montgomery curve B v^2 = u^3 + A u^2 + u by u = (1 + y) / (1 -
y) and v = u / x, with A = 2 (1 - d) / (1 + d) and B = -4 / (1 + d), and a
Montgomery point goes to the Weierstrass curve by X = u / B + A / (3 B) and
Y = v / B. The neutral element (0, 1) is the point at infinity and (0, -1)
is the Montgomery point (0, 0). The points of order 4, (±sqrt(-1), 0), take
the general formula. No other point is exceptional while d is not a square.
M PMUL finds v for u on the curve, or on the quadratic twist g v^2 = u^3 +
A u^2 + u with g the smallest non-square, and multiplies on the Weierstrass
model of whichever holds the point. The point at infinity comes back as
u = 0.

ED_VERIFY on edwards25519 takes its verdict from ``EVP_DigestVerify`` with
``EVP_PKEY_ED25519``, over the message that the testbench keeps beside the
digest SHA-512(R, A, M) that it hands the engine. The model computes the
same verdict by the mapping and by RFC 8032's encoding, and stops the run
when the two differ. On the random EdDSA contexts only the mapping runs.
X25519 and X448 go through ``EVP_PKEY_derive`` and the curve tag through
SHA-512, for the build F operations.

``make top-model`` checks the model against the typed-in RFC 8032 section
7.1 vectors (``dv/tests/cases/ed25519_rfc8032.txt``, all but TEST 1024) and
RFC 7748 section 5.2 vectors with the 1 and 1,000 iterations
(``dv/tests/cases/xdh_rfc7748.txt``). It compares random raw E commands
with affine Edwards addition and random M PMULs with RFC 7748's x-only
ladder, both written apart from the mapping, and random X25519 and X448
through EVP with the mapping. It loads every curve of the case file with
each CTX_LOAD fault alone and checks the status of every operation on every
form. It also prints what the installed OpenSSL does with the inputs that
RFC 8032 leaves to the verifier.

The curves come from ``dv/tests/cases/curves_em.txt``, which
``dv/tests/gen_curves.sh`` writes with PARI/GP (``apt-get install
pari-gp``). The generator counts points with SEA on the Weierstrass model,
checks p and n with ``isprime``, checks n G in Edwards coordinates and, for
M, the twist order on random twist points. Only the generator needs PARI/GP.

=================  ============================================================
Test               What it checks
=================  ============================================================
em_ctx_load        CTX_LOAD of the case file's curves (PART 0 edwards25519,
                   curve25519, e192, m192; PART 1 the 224 to 256-bit curves;
                   PART 2 curve448; PART 3 the 384 and 521-bit curves, which
                   no run list holds while the case file lacks them), each
                   used after its load, then 18 loads with one
                   fault each (FORM 3, the other form, p even, p + 2, d or A of
                   0, -1, 4, not below p or ±2, Gx not below p, G off the
                   curve, n + 2, n of 159 bits, n two bits wider than p, h of
                   0, another h, G of odd length)
em_form            every operation on a W, an E whose p = 1 mod 8, an EdDSA
                   and an M context, and on a context that is not VALID
                   (FORM, BAD_OPCODE in build V, CTX_INVALID)
ed_verify          RFC 8032 vectors as directed ED_VERIFYs, each also with a
                   byte appended to M, then every ED_VERIFY kind on
                   edwards25519 (PART 0) and on e255 and e255b (PART 1)
em_raw             PADD, PDBL, PCHECK, PMUL and PMUL2 on E and PMUL on M for
                   every kind below, with FMUL and FINV mod n, parts as in
                   ``em_ctx_load``
ed_verify_mix      ED_VERIFY beside VERIFY and MODEXP on two rings, with
                   reloads of the contexts in use in ring order
ed_bus_error       SLVERR and DECERR on each ED_VERIFY operand, and a failed
                   record write
ed_abort           an abort with ED_VERIFYs in flight, then a reset with
                   ED_VERIFYs in flight and fresh loads after it
perf_ed            64 valid ED_VERIFYs on edwards25519 with 16 in flight on
                   one ring, each verdict also taken from EVP before the run,
                   for the cycles per verification and the lane use
=================  ============================================================

``perf_ed`` belongs to ``make perf`` rather than to ``test-top``, because it
needs the simulator with the lane probe. It fails when the model finds one of
its signatures invalid, when EVP gives fewer verdicts than there are jobs, or
when a record differs from the model. A figure that misses its target fails
``make perf`` rather than the test, as for the VERIFYs of ``perf``. The
sign-off document describes how both tests count.

The faults on h, FORM, Gx, G and n + 2, and another h on an M curve, fail
alone. The others also break a second check: p + 2 and an even p move G off
the curve, a d of 0, -1 or 4 or an A of ±2 does too, and an n of 159 bits or
one two bits wider than p does not take G to the neutral element. The case
file has no E curve over p = 3 mod 4 and none with a square d, which those
two checks would need to fail alone. The M check n^2 > 16 p cannot fail
alone at all, because (p + 1 - h n)^2 <= 4 p with h at most 255 already
gives n^2 > 16 p for p above 2^22. Another h on an E curve loads with OK,
since CTX_LOAD does not check the number of points of E.

The ED_VERIFY kinds are a valid signature, M changed after signing, a bit of
R flipped, S + 1, S = L, S above L (S + L, or near 2^256), A with y not below
p (the neutral element as y = p + 1 or a point of order 4 as y = p), R as
the neutral element with S = k a in canonical and in y = p + 1 encoding, A
with x = 0 and the sign bit set, an A that does not decode, A of small order,
A and R with a small-order component, and operand lengths of 31 or 33, 63 or
65 and 32 or 65 bytes. The raw kinds are random points with and without a
small-order component, the neutral element, P + (-P), s P + (n - s) P, the
points of order 2 and 4 doubled, P off the curve, a coordinate not below p,
a point operand of odd length, scalars of zero, one and n, and for M PMUL
u = 0, u = ±1, u on the twist and k of bitlen(p) + 1 bits.

With OpenSSL 3.5 the self-check finds what the ED_VERIFY section of the
interface specification says: a y not below p in A is reduced, x = 0 with
the sign bit set decodes as x = 0, S not below L fails, R is compared as
bytes, so a non-canonical R fails, and small-order components of A and R
count without a cofactor.

Not covered yet: ED_SIGN, ED_KEYGEN, XDH and XDH_KEYGEN on the engine, the
curve tags in ``s_key`` messages and the key store's types (the testbench's
key driver sends no tag words yet), MSG_CHANGED, TEST 1024 of RFC 8032, and
random E and M curves of 384 and 521 bits. The generator found no 384-bit
curve within 20 minutes of search per curve on a loaded machine and has not
searched for 521-bit ones, so the case file lacks them.

Per-change coverage
~~~~~~~~~~~~~~~~~~~

``make test`` keeps the top-level runs below (``TOP_RUNS`` in ``test-top``
on ``isk_top_v``, ``TOP_F_RUNS`` and ``TOP_F_V_RUNS`` in ``test-top-f`` on
``isk_top_f``, curves up to 256 bits) and ``ct-short``. Every other
top-level run is in ``test-top-long`` or ``test-top-long-f``. The table
names, for each command, status and case, the per-change runs that issue
it. A status is listed only where the test's prediction allows that status
alone, unless the row says otherwise.

=========================  ==================================================
Item                       Per-change runs
=========================  ==================================================
CTX_LOAD                   every run loads its curves with it;
                           ``ctx_load.1.0`` loads eight named curves
VERIFY                     ``verify.1.0`` (secp256k1, every verify class and
                           digest length), ``ctx_reload_traffic.1``,
                           ``abort.1``; on
                           ``isk_top_f`` ``verify.1.0`` and ``abort.1``
KEY_CHECK                  ``verify.1.0``, ``field_raw.1.0`` and the
                           context check of ``ctx_load.1.0``, ``abort.1``,
                           ``bus_error.1`` and ``desc_error.1``
DECOMPRESS                 ``field_raw.1.0`` (both y parities)
FADD, FSUB, FMUL, FSQR,    ``field_raw.1.0`` (mod p and mod n); FMUL also in
FINV, FEXP                 ``ctx_reload_traffic.1`` and ``bus_error.1``
PADD, PDBL, PCHECK, PMUL,  ``field_raw.1.0``; on E and M contexts
PMUL2                      ``em_raw.1.0`` (edwards25519, curve25519 and
                           the 192-bit curves)
CTX_LOAD of forms E and M  ``em_ctx_load.1.0`` (each
                           check failing alone, then good loads)
ED_VERIFY                  ``ed_verify.1.0`` (RFC 8032 vectors and random
                           signatures), ``ed_verify.1.1``,
                           ``ed_verify_mix.1``, ``ed_bus_error.1``,
                           ``ed_abort.1``; on ``isk_top_f`` ``ed_verify.1.0``
MODEXP                     ``modexp_sizes.1.0`` (1 to 16 words, full-length
                           exponents), ``modexp_values.1.0``,
                           ``modexp_values.1.1`` and ``modexp_bus_error.1``
                           on ``isk_top_v``, ``modexp_values.1.0`` and
                           ``modexp_bus_error.1`` on ``isk_top_f``;
                           ``modexp_limit.1.0``, ``modexp_limit.1.4``,
                           ``modexp_abort.1`` and ``modexp_reset.1`` on
                           ``isk_top_v``; ``modexp_ct.1`` on ``isk_top_f``.
                           Build F runs its moduli above 1,024 bits in
                           ``test-top-long-f``
SIGN, ECDH, KEYGEN         ``keyed.1.0`` (secp160r1), ``keyed_random.1``,
                           ``key_zeroize.1``,
                           ``key_errors.1``, ``rng_abort.1`` and ``ct-short``
                           (P-256)
undefined opcodes          0x00 and 0xFF in ``field_raw.1.0``, and in the
                           coalescing runs, whose quick jobs pick 0x00, 0xFF
                           or an FMUL without a context at random
OK                         every run
SIG_INVALID                ``verify.1.0`` (r or s zero, r = n, s >= n,
                           flipped signature or digest, forged signatures)
RANGE                      ``verify.1.0`` (Q out of range), ``field_raw.1.0``,
                           ``errlog_kinds.1``, ``modexp_values.1.0`` and
                           ``.1.1`` (an operand byte above 4,096 bits, b not
                           below m), ``ed_verify.1.0`` (wrong lengths)
NOT_ON_CURVE               ``verify.1.0``, ``field_raw.1.0``
NOT_SQUARE                 ``field_raw.1.0`` draws x at random for each of
                           its DECOMPRESS jobs on secp160r1 (p = 3 mod 4), so
                           about half of them give NOT_SQUARE; no run forces
                           it
INFINITY                   ``field_raw.1.0`` (P + (-P), k = 0)
CTX_INVALID                ``field_raw.1.0`` (a context never loaded),
                           ``ctx_load.1.0`` (VERIFY after a rejected load),
                           ``ctx_inval.1``, ``key_errors.1`` (a context
                           never loaded), the coalescing runs
CTX_BUSY                   ``ctx_reload_traffic.1``, which accepts OK or
                           CTX_BUSY for each of its three reloads; with seed 1
                           all three are refused with CTX_BUSY, as its log
                           prints
CTX_PARAM                  ``ctx_load.1.0`` (a load with n = 2 and one with G
                           off the curve)
KEY_EMPTY                  ``key_errors.1`` (slots 16 and 31, never loaded)
BAD_OPCODE                 ``field_raw.1.0`` on ``isk_top_v`` (0x00, 0xFF and
                           SIGN), the coalescing runs
DESC_ERROR                 ``desc_error.1``, ``errlog_kinds.1``,
                           ``errlog_overflow.1``
BUS_ERROR                  ``bus_error.1``, ``ctx_load_killed.1``,
                           ``errlog_kinds.1``
ABORTED                    ``rng_abort.1``; ``abort.1`` (both builds),
                           ``abort_desc_read.1`` and the abort during
                           CTX_LOAD of ``ctx_load_killed.1`` accept OK or
                           ABORTED for each job the ring had accepted
KEY_INVALID                ``key_errors.1`` (zero, n, wider than n, a P-521
                           key on P-256)
SUBGROUP                   ``ecdh_even_order.1.0`` (peers of order 2, 4, 2n
                           and 4n on a curve of even order)
MODULUS                    ``modexp_values.1.0`` and ``.1.1`` (m even, 1, 0
                           and empty), ``modexp_bus_error.1`` (with a failed
                           record write)
FORM                       ``em_form.1`` (every opcode on every form) on
                           build V; build F runs it as a listed known
                           failure
build V                    ``test-top``
build F                    ``test-top-f``, ``ct-short``
abort                      ``abort.1`` (both builds), ``abort_desc_read.1``,
                           the abort during CTX_LOAD of ``ctx_load_killed.1``,
                           ``rng_abort.1``
context reload under       ``ctx_reload_traffic.1`` (a reload of the context
traffic                    in use, refused or waited out) and
                           ``ctx_reload_busy.1`` in ``test-top-long`` (a
                           reload of an idle valid
                           context while jobs hold another), both on
                           ``isk_top_v`` only; not in the per-change run of
                           ``isk_top_f``
ring of 4,096 descriptors  ``ring_wrap.1`` (filled, completed at index 4,095
                           and wrapped)
bus errors                 ``bus_error.1`` (operand read, result write with
                           SLVERR and DECERR, and record write), ``desc_error.1``,
                           ``ctx_load_killed.1``, ``errlog_kinds.1``, all on
                           ``isk_top_v``; not in the per-change run of
                           ``isk_top_f``
curves of even order       ``even_order_verify.1.2`` (VERIFY, KEY_CHECK,
                           DECOMPRESS) and ``ecdh_even_order.1.0``
failure while a job waits  ``rng_abort.1``
for entropy                (``isk_top_f``)
long rings and the         ``modexp_limit.1.0`` (limit 1) and
long-slot limit            ``modexp_limit.1.4`` (a lowered limit),
                           ``modexp_values.1.0`` and ``.1.1``,
                           ``modexp_sizes.1.0``
outstanding write limit    ``write_limit.1`` (both builds)
combinational paths        ``comb_paths.1`` (both builds)
short resets               ``reset_short.1.0`` (1 cycle, both builds),
                           ``reset_short.1.1`` and ``.1.2`` (2 and 3 cycles,
                           ``isk_top_v``)
random mix                 ``keyed_random.1`` (``isk_top_f``); the build V
                           random mix (``random.1`` to ``random.3``) is not in
                           the per-change run
=========================  ==================================================

The per-change lists are sized so that the test command finishes within 90
minutes on two cores. These runs were taken out of them and kept in the
long lists, where every command, status and error path above still has a
per-change run of its own:

=================================  ==========================================
Runs                               Now in
=================================  ==========================================
``modexp_mix.1``,                  ``test-top-long`` (``TOP_EXTRA_RUNS``)
``ring_order.1``,
``ctx_fence.1``,
``em_ctx_load.1.1``,
``em_raw.1.1``,
``ctx_reload_busy.1``,
``modexp_sizes.1.1`` to ``.1.3``,
``modexp_values.1.2``,
``modexp_limit.1.1`` to ``.1.3``
``keyed_composite.1``,             ``test-top-long-f`` (``TOP_F_EXTRA_RUNS``)
``blind_even.1``,
``modexp_sizes.1.0``,
``kill_entropy.1``,
``ecdh_even_order.1.1`` and
``.1.2``, ``modexp_values.1.1``,
``pmul_even.1`` (all on
``isk_top_f``)
mutant rows outside                ``make mutants MUTANT_SET=all``
``dv/mutants/per_change.txt``
=================================  ==========================================

Interrupt coalescing and the error log
--------------------------------------

The coalescing and error-log tests run in ``test-top`` with the others, and
you run one alone with ``make build/top/runs/TEST.SEED.log`` (for example
``make build/top/runs/coal_count.1.log``). A model in
``dv/tb/isk_regs_model_pkg.sv`` watches both buses at every clock edge. It
takes a completion from the write response of each completion record, an
acknowledgement or a settings write from the edge at which s_axil has taken
both its address and its data, and a failed transfer from each SLVERR or
DECERR beat or response on m_axi. From these it predicts, per ring,
``PENDING`` exactly and ``CPL``, ``CPL_ERR``, ``ERR`` and ``irq`` within the
tolerances of the interface specification, and the error-log record of each
failed completion.

The model checks by itself every ``irq`` level at every edge and every read
of ``PENDING``, ``IRQ``, ``IRQ_EN``, ``COAL``, ``COAL_TICK``, ``LONG_LIMIT``
and ``IRQ_STATUS``. An s_axil read returns the state before the edge that
takes its address. A read taken at the edge after a write acted still
returns the registers as they were before that write, with the completions
counted in the write's cycle, and the model checks it against that value
unless the write was held. ``irq`` and the ``IRQ`` bits may follow a change
of their cause by up to 2 cycles, except that a read of ``IRQ`` taken at the
second edge after an acknowledgement acts must show ``CPL`` clear unless a
completion has set it again. The timer sets ``CPL`` between ``TIMEOUT`` x
(``COAL_TICK`` + 1) and (``TIMEOUT`` + 1) x (``COAL_TICK`` + 1) cycles after
the completion that started it, widened to the shortest and longest tick
when ``COAL_TICK`` changes while the timer runs. A ``COAL`` write takes
effect in the cycle after it acts, and the model accepts either setting in
the cycle in which it acts. A write that s_axil takes while the
response to the previous write still waits for ``s_axil_bready`` may act in
any cycle up to the one that begins at the edge taking that response, so the
model leaves the registers it writes unchecked until then and ``PENDING``
known only as a lower bound when completions met a held acknowledgement.
``ERR`` is set at most 2 cycles after the record's ``COMP`` advance. Where the
outcome depends on a choice the specification leaves free, the model accepts
either value until the next acknowledgement settles it.

The model places a record's ``COMP`` advance one edge after the edge that
takes its write response on m_axi, where the interface specification counts
the completion. For a diagnosis run you can place it N edges after the
response with ``+COMP_LATENCY=N`` on the simulator command line, and no run of
``test-top`` sets it. ``+REGS_TRACE`` prints every
s_axil write, record and ``irq`` change the model sees.

=================  ============================================================
Test               What it checks
=================  ============================================================
coal_count         three random rings with ``COUNT`` 1 to 8 and no timeout,
                   waves of quick jobs (BAD_OPCODE, CTX_INVALID); software
                   acknowledges on ``irq``; at least 10 ``CPL`` sets by count
                   and no timer window
coal_timeout       ``COUNT`` 8,191 (never reached) and ``TIMEOUT`` 1 to 4 with
                   ``COAL_TICK`` 15 to 40; at least 8 timer windows and no
                   set by count
coal_both          four rings with ``COUNT`` 0 (acts as 1) or 2 to 6 and
                   ``TIMEOUT`` 1 to 3, with raw field commands on secp256k1
                   mixed in for varied latency
coal_change        ``COUNT`` lowered below ``PENDING`` sets ``CPL`` at once;
                   ``TIMEOUT`` shortened below the elapsed time fires at once;
                   then random traffic while ``COAL`` (also with byte
                   strobes), ``COAL_TICK`` and ``IRQ_EN`` change every 100 to
                   1,200 cycles
coal_ack_race      acknowledgements back to back while completions stream in,
                   with ``COUNT`` 1 and then ``COUNT`` 3 with a timeout; at
                   least 3 acknowledgements meet a completion in one cycle,
                   and ``PENDING`` is exact after each
coal_write_timing  reads of ``COAL``, ``PENDING``, ``IRQ`` and ``COAL_TICK``
                   at the first edge after the edge that takes a write to
                   them (the value before the write) and at the second (the
                   value after it); ``PENDING`` read at the first edge after
                   a record's write response (without the completion) and at
                   the second (with it); then a ``COAL`` write whose response
                   is held while an acknowledgement is taken behind it, a
                   read of ``PENDING`` inside the held write's window and one
                   at the edge after the held response is taken, which must
                   read 0
coal_read_edges    three rings under quick traffic while writes of ``IRQ``,
                   ``COAL`` (also with byte strobes), ``IRQ_EN``,
                   ``COAL_TICK`` and ``LONG_LIMIT`` go out with a read of the
                   same ring's registers or of a global register taken at the
                   write's edge, at the next edge (half of them) or at the
                   one after; every read must be taken at the edge aimed at,
                   at least 100 reads at the next edge must be checked against
                   the value before the write, and at least 10 of them must
                   read ``PENDING`` after an acknowledgement
errlog_kinds       on two rings, twice: an operand read with SLVERR and one
                   with DECERR, a result write error, a descriptor read error,
                   a completion record write error and an operand out of
                   range, each followed by a good job; every record's ring,
                   index, status, response, write and CPL flags, ``ADDR``
                   flag and address against the model; ``ERR`` and
                   ``CPL_ERR`` set; a POP of an empty log
errlog_overflow    20 descriptor errors into an empty log keep the first 16
                   and count 4 lost with ``OVERFLOW``; POP and CLEAR; 5 more
                   into a log of 13; then pops 0 to 40 cycles apart against
                   48 pushes into a full log, where every popped record must
                   follow push order, at least one record must be lost and
                   the lost count must equal the records never popped
reset_busy         reset with 6 records in the log, a timer running and jobs
                   in flight; ``ERR_STATUS`` and ``COAL_TICK`` read in the
                   first cycle after reset, the first-cycle ID read and
                   ``IRQ_EN`` write, every coalescing register at its reset
                   value, then traffic on the reset settings
cmd_write_timing   command writes read at the first edge after the edge that
                   takes them (the value before the write) and at the second
                   (the value after it): ``CTX_INVAL`` of idle VALID contexts
                   with ``CTX_STATE``; ``CTRL`` clearing and setting
                   ``ENABLE`` of an idle ring with ``STATUS`` and ``CTRL``;
                   ``ABORT`` of an idle running ring, written with and
                   without ``ENABLE``, which must clear ``ENABLE``; accepted
                   ``SIZE`` writes with ``FETCH``, ``COMP`` and ``PROD``;
                   then the plain registers ``PROD``, ``LONG_LIMIT``, ``IRQ``
                   (``CPL`` acknowledged) and ``ERR_CTRL`` (``POP``) the same
                   way
stop_fetch_race    six FINVs on secp160r1 on a fresh ring of 64 entries with
                   an in-flight limit of 16, a ``PROD`` write taken at edge p
                   and, at each edge p + 2 to p + 9, a ``CTRL`` write that
                   clears ``ENABLE`` (eight cases) or writes ``ABORT`` with
                   ``ENABLE`` (eight cases) taken with a read of ``FETCH`` at
                   the same edge; once the ring has stopped, at most 2 more
                   descriptors may have been read on m_axi than that read
                   returned, ``FETCH``, ``COMP`` and the records must match
                   the descriptors read, every one completes OK after a
                   disable and ABORTED (or OK) after an abort, no other
                   record is written and ``ENABLE`` reads 0
=================  ============================================================

The saturation of the lost count at 65,535 is tested in ``test-regs`` alone,
which drives the register file's error input directly, because the top level
would need more than 65,000 failed completions.

Gate-level tests
----------------

``make test-gate`` simulates each unit's routed or synthesized netlist in
Icarus with the ASAP7 cell models, started from X, and compares its outputs
with the RTL's run of the same unit testbench.

Each unit's RTL list is ``GATE_RTL_<unit>`` in ``dv/gate/gate.mk``. The RTL
run compiles only that list, and the reset check looks for the reset
registers of those modules in the netlist, so a list that misses a file
would leave part of the unit unchecked. ``make lint`` therefore runs
``lint-gate-lists``, which elaborates each unit in slang from its list
alone, once as the RTL run compiles it and once with the defines of
``syn/pnr/config.mk`` and the macro models of ``dv/macros``, as synthesis
sees it. It takes about a second, and every ``make test-gate-<unit>`` runs
the same check first.

The DMA's testbench (``dv/gate/tb_gate_isk_dma.sv``) runs 800 cycles. It
fetches three descriptors, one of them from an address that answers with
SLVERR, writes four completion records, one to such an address, and issues two
short loads, one long load of 32 bytes, eleven element stores and three long
stores. The bus and operand memory ports are ready at random, and each bus
read returns data derived from its address.

A burst whose address is taken from cycle 118 on gets its write response 50
cycles after its last beat, so the master's four outstanding writes are
reached. The first long store reads a bit length of 3,000 and writes its 375
bytes across a 4 KB page. It arrives between element stores, so the element
store engine holds stores while the long bursts go out and then waits for
their responses. The second reads a bit length of 4,200, which the engine
takes as 4,096, and follows three element stores and a record whose writes
fill the limit, so its bursts wait for their responses. The third reads a bit
length of 0, which the engine takes as 8, and writes its one byte between two
element stores to an address that answers with SLVERR, as one earlier element
store does. The responses to these three bursts are held until cycle 618 and
then given back to back, so the long burst's response meets ``m_axi_bready``
low while the first element store's completion is reported. The testbench
supplies each long store's bit length in word 1 of its ``srcb`` register. It
prints the long store bursts, the write responses, the write errors reported
and the cycles in which a response waits for ``m_axi_bready``, and the run
fails when a long store does not complete or more than four writes are
outstanding on the bus. ``zeroize`` is pulsed twice, but the netlist is build
V's, which has no staging clear.

The macro models read the addressed row in every enabled cycle, a write
cycle included, and hold their output while disabled. The platform's own
models drive an unknown output while disabled instead, and
``make test-key-macros`` also passes with a copy of the model that does so,
where Verilator gives the unknown bits random values.

The ring's testbench (``dv/gate/tb_gate_isk_ring.sv``) runs 500 cycles on
rings 0 and 5 and acts as the DMA and the sequencer. Ring 5 is long from the
start with ``long_limit`` at 1. At cycle 158 ring 0 turns long with two more
descriptors and the limit rises to 2, at cycle 178 the limit drops back to 1
while two long slots are in use, and at cycle 308 ring 0 is short again and
wraps past its last index. ``long_used`` is compared with the other outputs
and must be zero after reset.

The sequencer's testbench (``dv/gate/tb_gate_isk_seq.sv``) drives build V
traffic for 4,000 cycles and uses only the ports of ``isk_seq``. At a reduced
slot count (``PNR_SEQ_SLOTS``) it uses only those slots and runs 64,000
cycles divided by the slot count (16,000 cycles at four slots), so that the
least used units still take a few hundred micro-ops. In about half
of the cycles in which a slot is free it starts a job there, with an opcode
drawn from every build V command, CTX_LOAD, MODEXP (one start in eight), and
the rejected SIGN and 0x7f. Contexts 0 to 7 hold curves of 160 and 256 bits over every a-class and are
never reloaded, and CTX_LOAD and one job in eight use contexts 8 to 15. The
testbench follows the context references and loads as ``isk_ctx`` does.

Every micro-op that a port hands over joins the queue of its unit, which is
the next of the four multiplier lanes in turn for a short product, the bound
lane for a long micro-op, the ALU or the addressed AUX unit. In each cycle a
unit reports the source reads of its three oldest micro-ops, or the writes of
one whose reads are done, on the bank event ports, one event per bank. It
completes its oldest micro-op once that has no access left. A long operand
counts as its eight registers, as the table of long operands in the
microarchitecture gives them. SCAL LWIN reads two registers of its group and
LMVO writes one to eight of its registers, drawn at random. Each long context
holds up to two long micro-ops and keeps ``long_ready`` set while it holds
fewer, so its ready falls only in a cycle in which it takes one. A long
micro-op presented to a long context that is not ready fails the test. A lane
keeps room in its queue for the long micro-ops of its two long contexts. A unit stalls in 20% of cycles and is ready in 85% of cycles while its
queue has room. The completions carry random flags, except that a compare
finds its operands in range and nonzero in most cases, so that most jobs get
past their input checks. A NEXTD gives a random digit index. A LOAD fails with
BUS_ERROR in 2% of cases, and a LOAD with ``LONG`` ends with RANGE in 2% of
the others. A MODCHK fails with CTX_PARAM in half of them, so
that most context loads end early and more of them fit into the run. PRE
LCHK sets ZERO in 20% and CARRY in 10% of cases, so that most MODEXPs bind
half a store and both halves of a lane get bound, and fails with MODULUS in
3%. LMVI with ``CHECK`` sets CARRY in 3%, LCMP finds b below m in 95%, SCAL
LWIN finds no piece left in 35%, and a NEXTD of a MODEXP ends its piece in
20%, so that MODEXP jobs reach their LMVO within the run. Every 200 cycles the jobs older than
1,000 cycles, and each other job with a chance of 5%, are aborted.

At the end the testbench prints the micro-ops taken on each port and AUX
unit, the long micro-ops by operation and by long context, and the MODEXP
jobs started, done and done with OK. It fails when the MUL port, the ALU
port, an AUX unit other than ``isk_key`` or the long contexts together took
fewer than 100, or when no LBIND or no LMVO was taken. Only build F's programs address ``isk_key``,
and the netlist is build V's, so its count is printed but not checked. The
ALU port is often held off, because every register access in the testbench
takes one of the four bank event ports for a cycle and the ALU's micro-ops
need the most of them.

The results below come from ``make test-gate-isk_seq`` on ``rtl/`` tree
8e372444, on the flat netlist that ``make pnr-synth UNIT=isk_seq``
synthesized (159,096 cells, 63 minutes on a shared machine). The netlist left
reset with all 4,368 bits of its reset registers known, and 515,956 known RTL
output bits matched over 4,000 cycles, with the issue payloads compared only
while their valid is asserted. The run started 333 jobs, of which 317 were
done and 36 ended ABORTED. Of its 34 MODEXPs, 31 were done and 17 of them with
OK.

=============  ===============  ===================
Port or unit   Micro-ops taken  Cycles with valid
=============  ===============  ===================
MUL            2,574            2,843
ALU            1,863            3,563
AUX isk_dma    742              879
AUX isk_ctx    470              552
AUX isk_pre    134              151
AUX isk_scal   430              508
AUX isk_key    0                0
=============  ===============  ===================

Of the MUL micro-ops, 816 were long: 27 LBIND, 624 LMUL, 24 LRMOD, 24 LDBL,
20 LCOPY, 26 LCMP, 54 LMVI and 17 LMVO. Long contexts 0 and 1 of lanes 0, 1
and 2 took 229 and 104, 152 and 24, and 230 and 77 of them, and lane 3 took
none, because the binding table packs halves into lanes that are already in
use.

At four slots (``PNR_SEQ_SLOTS=4``, the synthesized netlist of 66,212 cells,
no routed one) the same target passed over 16,000 cycles: 1,040 reset bits
known, 1,075,534 known RTL output bits matched, 5,777 MUL micro-ops of which
1,650 long, 4,931 ALU micro-ops and 1,236, 833, 257 and 932 on the AUX units,
and 57 MODEXPs started, of which 55 were done and 36 with OK.

The lane's testbench (``dv/gate/tb_gate_isk_mmul_lane.sv``) runs 3,000
cycles, or 4,000 when the lane has long mode. Each of the 16 contexts holds
two odd moduli of one to ``MAX_WORDS`` words with their Montgomery
constants, and a micro-op takes the word count of the modulus it names, so
its word count never exceeds ``MAX_WORDS``. While the issue port is free the
testbench offers a new micro-op in 60% of cycles, and in 2% during every
fourth stretch of 512 cycles (cycles 1,536 to 2,047), so that the lane
empties. It stops issuing in time for every product to finish. The read,
write and modulus ports are ready in 75% of cycles and answer with random
data after their latencies, and with other random values in between. In
about one cycle in 40 a context with no product in flight is reloaded with
new moduli and a new generation. At the end the testbench prints the
micro-ops taken at each word count and the read, write and fetch counts. It
fails when fewer than 100 micro-ops are done, when a word count took none,
or when a taken micro-op is not done.

A lane of four-word chunks also runs long micro-ops between the products,
which then use contexts and slots 0 to 13 only. Each long context runs two
jobs in turn on slot 14 or 15: long context 0 at 8 and 5 words and long
context 1 at 3 and 1 word, the first of each with the modulus's top bit set.
A job binds the context, loads m, a and b (b with junk above its words and
the range check), multiplies a by b, squares the product, multiplies b by
one, copies the square, compares it with its copy and a with b, and moves
three results out. A micro-op that reads or writes registers is offered only
when its context has nothing in flight, and the next one waits for it, as
the sequencer's scoreboard would have it. Long micro-ops are offered in half
of the free cycles. The testbench answers reads of the long slots from its
own register image and writes the moved-out rows into it.

The expected values come from the testbench's own model, not from the RTL.
It reduces a·b modulo m at full width and then halves the remainder modulo m
once for every bit of R, so it shares no step with the lane's word-serial
reduction. At each long done the testbench compares the flags with the
model's, which are the carry of a range check and the equal and less-than
flags of a compare, and after a move out it compares the rows written with
the model's value. It fails on any difference and when a long micro-op is
not done by the end of the run.

With ``PNR_LANE_REDUCED=1`` the netlist, the RTL and the testbench are all
built at the reduced sizes of the multiplier's layout, which the target
reads from ``syn/pnr/config.mk``, so the products have one to four words.
That lane has 8-bit words in four-word chunks and so long mode, and its long
jobs have the same word counts as above, which at 8-bit words gives moduli
of 64 bits, 33 to 39 bits, 24 bits and 2 to 7 bits.

On ``rtl/`` tree c3f46f03 that run passed on the synthesized netlist of the
reduced lane (48,680 cells). All 367 bits of its checked reset registers
were known after reset, and 357,507 known RTL output bits matched over 4,000
cycles. The lane took 521 products (107, 161, 104 and 149 at one to four
words) and all 52 long micro-ops. Their 12 LMULs, 12 moved-out values of 72
words in all and 16 flag results matched the model.

``make test-gate-top`` runs one top-level test with the synthesized netlist of
one unit in place of that unit's RTL, for ``isk_dma``, ``isk_ring`` and
``isk_seq`` in turn. ``make test-gate-top-<unit>`` runs a single unit. The
netlist is the one that ``make pnr-synth UNIT=<unit>`` writes, which for the
sequencer is its flat netlist. The target fails when that netlist is missing,
so you must synthesize the unit first. It needs ``FLOW_HOME`` and is not part
of ``make test``.

Verilator cannot read the ASAP7 cell models, because they are written with
UDPs. Yosys therefore reads the slow-corner RVT liberty files without
``-lib``, so that every cell takes its liberty function, flattens the cells
into the unit and writes plain Verilog to ``build/gate_top/<unit>``. A cell
that has no function, such as a clock gate, fails the conversion. Before the
build the target checks that:

- the netlist has the RTL's ports, with the same names, directions and widths,
- the unit's instance in ``isk_top_v`` takes the unit's default parameters,
  which are the ones synthesized,
- slang elaborates ``isk_top_v`` over the netlist with no port width warning
  and no unconnected port.

The compiled copy of the netlist declares the unit's parameters at their
default values, because ``isk_core`` sets ``FULL_BUILD`` of ``isk_seq`` by
name. The gates do not read them.

The build V testbench is then compiled over the netlist without
``ISK_HANG_PROBE``, because the hang report reads registers that the netlist
no longer has. For the same reason the checkers bound into the swapped
modules are left out (``isk_dma_chk``, ``isk_dma_rd_chk``, ``isk_dma_writeback_chk``, ``isk_dma_wr_chk``,
``isk_ring_chk``, ``isk_seq_chk``, ``isk_rr_arb_chk`` and the cover checkers of
those modules). Every other checker stays, among them the core's result
checker and the port checker of ``isk_top_v``.
Verilator simulates two states and starts every flop from a random value, so
an unknown value after reset can show only as a wrong result. The reset from
X is checked by ``make test-gate``.

The run is ``GATE_TOP_RUN``, by default ``verify.1.0``. In it the DMA fetches
the descriptors and the digests of every length, the ring issues and completes
every job, and the sequencer runs VERIFY and KEY_CHECK on secp256k1. The run
is made first on the RTL simulator of ``test-top`` and then on the netlist
build, both on seed 1. A unit passes when both runs pass and the netlist run
checks the same number of jobs in the same number of cycles as the RTL run.

``make test-gate-top`` has not run on ``rtl/`` tree 8e372444, the MODEXP
RTL. Its run for ``isk_ring`` was stopped before the top-level build, because
the shared machine had no memory left for a whole-top compile, and the flat
``isk_seq`` was not started. The results below were measured with
``make test-gate-top-<unit>`` on a shared machine on ``rtl/`` tree e3a6b531, so the wall-clock times vary from run to
run. The RTL run of ``verify.1.0`` checked 35 jobs in 431,500 cycles.

================  =======  ======  ====================  ========  ==========================
Unit              Cells    Flops   Build                 Run       Result
================  =======  ======  ====================  ========  ==========================
``isk_dma``       50,239   7,448   273 s, 1,465 MB       65 s      passes, 35 jobs in 431,500
                                                                   cycles as on the RTL
``isk_ring``      74,752   11,689  297 s, 1,732 MB       68 s      passes, 35 jobs in 431,500
                                                                   cycles as on the RTL
``isk_seq``       154,258  10,377  440 s, 3,616 MB       72 s      passes, 35 jobs in 431,500
(flat)                                                             cycles as on the RTL
================  =======  ======  ====================  ========  ==========================

Cells are those of the synthesized netlist and flops those of the converted
one. The build column gives the compile's wall-clock time and its largest
process, and the run column the netlist run's wall-clock time. In every run
the core's result checker compared 198,761 results with no error. The builds
share the compiler cache, so a build's time also depends on what the builds
before it left there. The lane (about 294,000 cells,
four of them in the top) has not been run this way.

Proofs and mutants
------------------

``make formal`` proves ring order, exactly-once completion and slot safety
for two rings and four slots by induction, the bounded grant of the issue
arbiters, and the equivalence of the surviving mutants.

``make formal-mmul`` checks one multiplier lane built with 8-bit words, one
word per chunk and two-word moduli, so R is 2^16, and in its long task one
long product of the lane's long mode (below). The lane harness issues one
multiplication after reset, serves the operand reads three cycles and the
modulus two cycles after their grants, with free values on the buses at any
other time, and takes the result write.

The product proof meets in the middle at a reference recurrence
(``dv/formal/mmul/isk_mmul_cios_model.sv``). From the words of a, b, m and m'
it computes the CIOS steps in the lane's order (A then M, chunk 0 then 1, for
each iteration): each step's words and product, the quotient words q0 and
q1, the accumulator after each step and the result t after the final
subtraction. The ``lane`` task shows that the lane follows this recurrence
step by step and writes its t, and the ``cios`` tasks show, without the lane,
that t is a b R^-1 mod m. Only the ``array`` and ``mi`` tasks compare the
lane's multiplier trees with products, at 8 by 8 bits. The lane task takes
each product from them, and the recurrence tasks compare sums of the same
word products. The ``product`` check shows that such a sum is the integer
product.

The tasks cover every input of their domain, and each row gives the depth:

==========  ===============  ===============================================
Task        Depth            What it shows
==========  ===============  ===============================================
digit       combinational    with m m' = -1 mod 2^8, t + m (t m' mod 2^8) =
                             0 mod 2^8 for every 8-bit t, m and m'
array       induction, 4     the two rows that leave the array's tree sum to
                             x y with no carry out, for any x and y entering
                             three cycles earlier
mi          induction, 8     each quotient launch gives
                             ((t + a0 b) m') mod 2^8 five cycles later, where
                             t is the low accumulator word (zero on the first
                             iteration), and no quotient comes without a
                             launch
cios_low    combinational    for every odd two-word m with its m' and every
                             a, b < m, the recurrence's quotient words clear
                             both dropped low words
cios        combinational    for the same inputs, (t + c m) R = a b + q m,
                             where c is 1 when the final subtraction is taken
                             and q = q0 + q1 2^8. It takes the cios_low
                             result as an assumption.
cios_bound  combinational    for the same inputs, t < m
product     exhaustive       for all 2^32 pairs of 16-bit factors x and y,
                             the sum of the four 8 by 8 word products, each
                             shifted to its place, equals x y
control     bounded, 67      for any a, b, m and sources: the reads name the
                             issued slot and sources, the result goes to the
                             issued slot and register in two beats, and the
                             final write comes at most 64 cycles after the
                             issue (58 for a square)
cover       bounded, 67      the final write of a square and of a product,
                             under the assumptions of the lane task
lane        bounded, 67      for every odd two-word m with its m' and every
                             a, b < m and sources: each step's words, each
                             quotient launch (a0, b_i, m' and the low
                             accumulator word), each accumulator value and
                             the written result equal the recurrence's
long        bounded, 248     one LMUL at N = 9 words for the fixed m and B
                             and every A of the free low word: each of the
                             three rows written to the destination value is
                             its part of A B R^-1 mod m and goes to its row
                             of the region, in order, the last at most 217
                             cycles after the LMUL's acceptance. The other
                             long context never uses its store port, the
                             reads name the slot and the micro-ops'
                             registers, each micro-op reports one done with
                             its slot and no flags, and no register write,
                             modulus fetch or short step happens.
long_sim    simulation       the long task's assertions on 2,000 LMULs with
                             every input free (below)
==========  ===============  ===============================================

The lane task takes three results as assumptions: the row sum of each step
is the product of that step's recurrence words (array), each quotient word is
the recurrence's (mi), and the dropped low words of the recurrence are zero
(cios_low). The inputs of the first two are the step words and launch values
that the lane task itself checks three and five cycles earlier. Together the
tasks give result = t with (t + c m) R = a b + q m and t < m, which for odd m
is result = a b R^-1 mod m. The bound of 67 steps is reset, the issue, at
most 64 cycles to the final result write, and two more.

In the cios task, a b and q m are the sums of their 8 by 8 word products,
each shifted to its place, from the function ``word_product_sum`` of
``dv/formal/mmul/isk_mmul_formal_pkg.sv``. The product check applies the same
function to every pair of 16-bit factors in a Verilator simulation
(``isk_mmul_product_check.sv``) and compares it with the product of the
``*`` operator, so a b and q m in the cios task are the integer products.
The check passes only when it reports all 2^32 pairs and no mismatch. The
equivalence is checked by enumeration because no solver here decides it:
bitwuzla, yices, boolector and abc pdr each ran five minutes on it without
a result, and so did ABC's ``cec`` and ``&cec`` on the two circuits.

The ``long`` task takes the lane in its long mode, with 8-bit words in
four-word chunks, so that a row of the long store holds 32 bits. The modulus
has N = 9 words, which fill three rows, and R is 2^72. The harness
(``dv/formal/mmul/isk_mmul_long_formal.sv``) issues LBIND, an LMVI of m into
value 0, LMVIs of A and B into values 5 and 11 and an LMUL of A and B into
value 5, all to long context 0. It serves the register reads three cycles
after their grants and gives free words from N up, which the LMVIs must
clear. The task fixes m = 0xC93A5E71F02B8D64E3, B = 0xB407F92E6DC1583A9F and
the words of A above its low word (0x5DE21794C63F0BA8), and leaves the low
word of A free, so it covers 256 products. The harness computes the expected
value by multiply-then-reduce, as A (B R^-1 mod m) mod m with
R^-1 mod m = (m (-m^-1 mod R) + 1) / R, each remainder by restoring division.
The control of a long product does not depend on the values, so every
product moves its accumulator window the same way. From the second iteration
on the windows start off a row boundary, and the window of the last chunk
passes the end of the context's twelve positions, so all these cases are in
the proof.

The bound of 248 steps is reset, the 30 cycles to the LMUL's acceptance, by
which LBIND and the LMVI of m have run, and 217 cycles to the last row write.
The LMUL waits in the long context's queue behind the LMVIs of A and B.
``long_sim`` runs the same harness with ``FIXED = 0`` in Verilator with
``--assert`` (``dv/formal/mmul/isk_mmul_long_sim.sv``), so that every
assertion is also checked with all inputs free: random odd m with a nonzero
top word (all ones and 2^64 + 1 among them), A and B below m (0, 1 and m - 1
among them), either long context, random store values 1 to 23 and slot, and
at least one run in five a square with one value for A and B. Every run also has to
write its result. It measures 217 cycles from acceptance to the last row in
every run.

The long task uses abc's ``bmc3``, which folds the fixed control and values
frame by frame. Its time grows steeply with the free bits of A. With the 12
low bits free the task passed in 467 s on the loaded machine, past its 420 s,
bmc3 taking 291 s of it (54 s with 8 free bits in the run below). On a form
of the harness whose remainders came from the ``%`` operator, 16 free bits
ran more than four minutes on the first result row without an answer, and
all 72 bits more than two minutes, so only the low word is free. Yices
through smtbmc, on a form with a free long context and free store values,
took about 15 minutes for the first 50 steps.

The cios, control and lane tasks use yices, and the others but long use
bitwuzla, which is the faster of the two on mi. With bitwuzla the lane task
stayed at step 21, the second accumulator value, for two minutes before it
was stopped.
``make formal-mmul`` gives each task 900 s, so that a two-core machine
running other checks beside it stays inside the limit (it gave 420 s
before, and ``cios`` ran past that at a load average of about 30). It took
the times of the first
column, 5 min 26 s in all, on the shared 8-core machine when its tasks ran
one after another. The second column is a later run of
``make formal-mmul JOBS=2`` on ``rtl/`` tree e6ced392 with the long tasks,
two at a time beside other users' jobs at a load average of about 16, which
took 7 min 56 s in all. The long task's AIGER conversion took 122 s of it
(38 s of CPU) and bmc3 54 s. The tasks of every proof target, and the mutant
equivalence proofs, now run side by side in the job pool of ``make formal``.

==========  ========  ================
Task        Time (s)  JOBS=2, loaded
==========  ========  ================
digit              1                 2
array              8                24
mi                49                43
cios_low           2                 4
cios             122               292
cios_bound         2                 3
control           11                28
cover             40                93
lane              75               155
product           16                87
long                                206
long_sim                             14
==========  ========  ================

The times grow with the load on the machine. In a ``make formal`` run beside
the other proofs and other users' jobs, the lane task took 257 s. The cios
task adds the two sums of ``word_product_sum`` as the product check states
them. Yices takes 85 to 122 s on that form, against 3 s when all eight word
products were added in one loop.

The multiplier unit test asserts the same product property in simulation,
as result R mod m = a b mod m with result < m, for every result at 64-bit
words and every width from 160 to 521 bits.

``make formal-issue`` proves the sequencer's issue ports at their full size
of 16 jobs. The ``arb`` tasks take ``isk_seq_arb`` alone with 16 free
requests. The ``port`` and ``aux`` tasks take ``isk_seq_issue`` with 3-bit
payloads and one unit (as for MUL and ALU) or five units (as for AUX), with
free requests, units, payloads and unit readies. They assume only what the
sequencer drives: a single-unit port sees every job's unit as 1, and a job
offers toward one unit at most. Each proof watches one job, picked freely in
reset, and counts the cycles in which its masked request loses.

The proofs show that at most one job is granted, only a job with a masked
request, and one whenever any job has one, and that the watched job is
granted within 16 cycles in which it requests, however its requests come and
go. For the port they also show that a request is masked with the exact room
register and, for AUX, with its unit's ``unit_ok`` register, that nothing is
granted without room, and that the port presents the oldest granted
micro-op, with its payload and unit unchanged, to that unit alone. Each job's
``granted`` register follows its grant by one cycle, and every hint copy is
set whenever its exact register is.

All three are unbounded proofs by k-induction at depth 2 with bitwuzla. The
induction step holds because of two more assertions: the arbiter's order has
no cycle of three jobs, so it is a strict total order, and the watched job's
count of lost cycles plus the number of jobs ahead of it is at most 15. Each
loss moves one job from ahead of the watched job to behind it, so the sum
never grows. The cover tasks reach, within 24 steps, a grant after 15 lost
cycles and a full port. The ``sim`` task runs the same assertions, which are
concurrent SVA, in Verilator on 200,000 cycles of random traffic, with one
harness instance per watched job. With yices the arbiter's induction step
took about 10 minutes, and abc pdr gave no result in 12 minutes.

``make formal-issue`` gives each task 900 s. With two jobs on the shared
8-core machine it took 2 min 20 s, and its tasks took these times:

===========  ========
Task         Time (s)
===========  ========
arb_prove          19
port_prove         14
aux_prove          26
arb_cover           4
port_cover          4
aux_cover           4
sim               140
===========  ========

The sim task spends about 90 s of its time compiling the simulator. In a
second run, with the compiler cache warm, it took 88 s and the proof tasks
took the same times within 1 s.

``make formal-seq`` takes the whole sequencer with every job context cut
into free inputs, and proves for one port per task (``PORT`` 0 to 2 for
MUL, ALU and AUX) the grant, buffer-order and bounded-wait assertions of
``dv/formal/seq/isk_seq_formal.sv``. The MUL task also checks that a long
micro-op is presented only to a ready long context. The proof tasks are
k-induction at depth 2 with bitwuzla and a 900 s limit, and
``doc/signoff.rst`` gives their times and the engines that did not decide.
On ``rtl/`` tree 8e372444 a copy of the harness whose bound on the watched
MUL job's lost cycles was two below the true one failed its induction step
with bitwuzla, so the engine does not pass that task vacuously.

``make eqy-split`` proves with eqy that ``isk_seq_job``, ``isk_mmul_lctx``
and ``isk_mmul_lane`` equal their RTL at the commit before they were split
into sub-units. The gold copy takes the three files of that commit with
``git show``, and the gate copy is the current RTL. The job context is proven
in both builds, the long context as long contexts 0 and 1, and the lane at
the product's size and at the size of the lane layout (8-bit words in
four-word chunks, four-word moduli). Modules that are the same in both copies
stay black boxes: the row engine in the long context, and the array, the
quotient path, the output stage and long mode in the lane. The target is not
part of ``make formal``. It proves the split alone, so it fails once the
logic of these modules changes on purpose.

With three proofs at a time beside other jobs, at a load of about 25 on eight
cores, the run took 713 s. The product-size lane took 700 s, the reduced lane
115 s, long contexts 0 and 1 took 179 s and 106 s, and the job context 178 s
in build V and 181 s in build F. A copy of ``isk_seq_score.v`` with the
partial writer's completion inverted, and a copy of ``isk_mmul_lmove.v``
that lets the LMVO buffer take a fourth row in flight, each failed its proof.

Mutants
~~~~~~~

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each
row is a one-line fault that is applied to its own copy of the tree and never
to the product. A row gives the file, the line drawn, its class (control or
data), the operator, the old and the new text, and the catching test.

``dv/mutants/draw.sh`` draws the lines with ``shuf`` from a fixed seed, half
control lines and half data lines, and gives each line the first operator of
its fixed list that applies. ``draw.sh SEED COUNT FILE...`` draws over all the
files together, ``--each`` draws COUNT rows from every file,
``--since REV`` draws only among the lines that revision REV does not have,
an argument ``@LIST`` names a file that lists RTL files, and ``--chosen``
appends a fault picked by hand. Generated files, the constant conditions of generate blocks
and lines that already have a row are never drawn. Rows are only appended. A
row leaves the table only when its copy does not build or its line is gone.

``make mutants`` runs ``dv/mutants/run.sh`` once per row and once more for
the table. For every row whose catching test
is listed in ``dv/mutants/enabled.txt``, it copies the tracked tree, replaces
the line that matches the old text nearest the line drawn, elaborates both
builds in slang and runs the catching test in the copy. A fault in
``rtl/ucode`` first assembles the ROM and the entry table again in the copy
with ``make ucode``. Each row ends in one of these results:

=============  ===============================================================
Result         Meaning
=============  ===============================================================
killed         the test reports a failure, an assertion fires or the
               testbench's cycle watchdog trips
survived       the test passes; the row passes only when
               ``dv/mutants/equivalent.txt`` names a proof that
               ``make eqy-mutants`` finishes, or ``dv/mutants/waivers.txt``
               gives a reason, for at most two rows
build error    slang, the assembler or Verilator rejects the copy, which is
               no kill
time-out       a wall-clock limit stops the run, which is no kill
=============  ===============================================================

A catching test is the narrowest test that exercises the line:

=================================  ============================================
Catching test                      Runs
=================================  ============================================
``test-<unit>``                    the unit test
``test-scal-f``, ``test-seq-f``    only the build F half of the scalar or
                                   sequencer test, for logic that only build F
                                   has
``test-seq-v``                     only the build V half of the sequencer
                                   test, for rows that it kills
``test-ucode-quick``               the microcode model with fewer cases per
                                   curve
``test-key-macros``                the key store test over the RAM wrapper's
                                   ASAP7 branch, with models of the macros
``build/top/runs/<run>.log``       one top-level run of build V, or of build F
                                   under ``runsf``
=================================  ============================================

A unit test row of the DMA engine runs with ``+cycle_limit=2000000``. Each
build of the DMA test takes under 400,000 cycles, so a copy that hangs trips the
testbench's watchdog at two million cycles instead of at 160 million, and the
watchdog is still a kill.

Each row is one job of the pool that the phases of the test command share,
except the sequencer rows. Every sequencer compile holds one of two locks,
and a row started on its own would hold its pool slot idle while it waited
for one, so the sequencer rows run one after another in two chains, each
chain one job that starts with the product's first checks. Their first
compiles wait on the locks behind the product's own sequencer compiles. A
unit row starts once the product has built the simulator that its catching
test needs. A top-level row starts with the other rows and, beside
``make test``, waits in its job until the product's simulator exists or the
product's top-level test has ended.
The copy compiles through the product's compiler cache, so only the C++ files
that the fault changes are compiled again. A top-level row builds the
whole-engine simulator in its copy while it holds a lock, so that only one
mutant's whole-top compile runs at a time. Beside ``make formal``, the table
takes the results of ``make eqy-mutants`` from that run instead of proving
the survivors again. ``dv/mutants/run.sh BUILD JOBS [ID...]`` still runs
rows on its own, JOBS at a time. The run of a top-level row is judged
by its ``.result`` file and its log. A result of PASS survives, and a FAIL
kills only with an assertion, the cycle limit or an error line of the
testbench. Any other FAIL is reported as a run without a verdict.

Five rows were picked by hand for faults that a line draw does not make:

====  ======================================================================
Row   Fault
====  ======================================================================
M79   a micro-op of the complete projective addition for a = -3 changed
      from MADD to MSUB
M80   the SCRUB after a job with secrets dropped, since the sequencer
      offers it only when the build is not build F
M81   the first G table entry read by the digit's index instead of by the
      full scan, which leaves the results unchanged and the trace
      dependent on the digit
M82   the SIGN redraw on r = 0 replaced by a NOP
M83   SIGN no longer marked as a build F entry point
====  ======================================================================

A surviving row is proved equivalent in ``dv/eqy`` by eqy (gold against
gate), by SymbiYosys (a miter of both copies from reset) or by a Yosys script
that compares both copies through equivalence cells and ends in
``equiv_status -assert``. ``dv/mutants/equivalent.txt`` names each proof and
gives its reason. A proof over the core keeps every unit but the one the
fault reaches as a black box, because the units are the same in both copies.

Rows M45, M53, M54, M63 and M70 were drawn on the bounds or conditions of
generate blocks and left the table, because neither build elaborates in
slang with them.

M69 sets the scalar multiplier's valid bits to ones in reset. The false
products are dropped before any BLIND reads them, so the entropy engine's
ports do not show the fault, but the multiplier's own ports do.
``isk_scal_mul_chk`` requires every valid product to leave exactly six cycles
after operands accepted since reset and to equal their product, so
test-scal-f fails on ``a_mul_valid`` in the first cycle after reset.

M75 returns ones for a modulus word past the ninth. ``m75_scal_ent.sby``
compares the entropy engine with its mutant from the same power-up state,
with ``nw`` from 3 to 9, and proves by k-induction at depth 3 that outputs
and state agree. The products of both multipliers are cut free and assumed
equal whenever their operands agree, so no multiplier is expanded to gates.
The proof assumes reset only in the first cycle, so later resets can be of
any length. Reset clears ``feeding_reg``, so no feed outlives a reset, and a
feed reads ``nw_reg`` only after an operation has loaded it.

M85 runs the loop that counts the reduction tree's levels once more, after
the row count has long reached its target. ``m85_mmul_tree.ys`` elaborates
both copies of the multiplier pool with their hierarchy and compares each of
the 36 tree instances port to port. Identical cells on the same inputs merge,
so every output pair is proven without SAT. A comparison of two whole lanes
needed more than 3 GB and did not finish.

Row M14 left the table because its line is gone: the sequencer's auxiliary
issue now advances through a skid buffer, and the condition it mutated no
longer exists.

Rows M89 to M98 were drawn with ``--since`` on release 1.0's commit, over
every RTL file that MODEXP added or changed, so only the new and changed
lines took part. The long-mode multiplier files take ``test-mmul-long`` as
catching test.

Other work changes ``rtl/isk_seq*.v``, ``rtl/isk_scal*.v``,
``rtl/isk_dma*.v``, ``rtl/isk_mmul_lane.v`` and ``rtl/ucode``. Their rows
(M01, M11, M15, M20, M24, M28, M30 and M80 in the sequencer, M02, M13,
M61, M62, M64 to M69, M71 to M76, M87 and M88 in the scalar unit, M07 to M09,
M47 and M48 in the DMA engine, M03 in the lane, M79 and M81 to M83 in the
microcode) are applied at the matching line nearest the one drawn, so they
follow edits above them, and a row whose text is gone is reported as such.
A row whose line moved into a sub-unit when its module was split names the
sub-unit's file and the line there. M11 and M80 moved to
``rtl/isk_seq_score.v``, and M03 to ``rtl/isk_mmul_phase.v``, where its line
now assigns the phase unit's output instead of declaring a wire. The fault
is the same.

DMA split
~~~~~~~~~

``make eqy-split-dma`` proves with eqy that splitting ``isk_dma`` into
``isk_dma_decode`` and ``isk_dma_rd`` into ``isk_dma_fetch`` and
``isk_dma_writeback`` changed no behaviour. The gold copy takes
``isk_dma.v`` and ``isk_dma_rd.v`` from the commit before the split
(``SPLIT_DMA_REV``) and the gate copy the RTL of the split commit
(``SPLIT_DMA_GATE_REV``, or the working tree when you set it empty). The
moved registers keep their names inside the new units, and the eqy files in
``dv/eqy/split_dma`` map them back. Three proofs run: ``isk_dma_rd`` alone,
and ``isk_dma`` with ``FULL_BUILD`` 0 and 1. Every partition must be proved
by the SAT strategy at depth 5. One after another, with ``JOBS=1`` on a
machine loaded about fourfold by other work, the three proofs took 290 s,
945 s and 722 s, 2,433 s in all.

Build F
-------

The build F runs use the same testbench over ``isk_top_f``, built with
``+define+ISK_BUILD_F`` from ``rtl/isk_f.f``. Two more drivers feed the new
ports. The ``s_key`` driver models the root of trust: it sends well-formed
messages and every malformed kind of the interface specification, with
random stalls between words. The ``s_rng`` driver sends words from a DRBG
seeded by the test seed, with random stalls and, where a test asks for
them, pauses of thousands of cycles.

The reference model holds the 32 key slots as the messages, KEYGEN jobs,
zeroize commands and resets the testbench reports leave them, and every
entropy word in the order the engine took it. It predicts each keyed job's
status (KEY_EMPTY, KEY_INVALID, RANGE, NOT_ON_CURVE, INFINITY, and
BAD_OPCODE in build V) and checks the results independently:

=======  =====================================================================
Job      Check
=======  =====================================================================
SIGN     ``ECDSA_do_verify`` against the public key of the slot's key. When
         the job ran alone, the model also finds the entropy offset whose draw
         k gives x(k G) mod n = r and checks s = k^-1 (e + r d) mod n.
ECDH     the x-coordinate of u D, where u is the peer's private scalar and D
         the public key of the slot, so the engine's d Q is never the
         reference
KEYGEN   Q on the curve and, when the job ran alone, Q = d G for the draw d
         at some entropy offset. A later SIGN with the slot is verified.
=======  =====================================================================

A draw is ``ceil((bitlen(n) + 64) / 64)`` whole words, the first word least
significant, with the bits above bitlen(n) + 64 dropped, and then reduced mod
n, as the interface specification states. A job that ran alone starts
drawing no earlier than six words before the count of words taken when it
was submitted, because the queue holds four. Jobs that share the engine
draw in an order the model cannot know, so their results are only
verified.

The directed tests choose the draws instead. When the engine is idle, the
queue holds the four words before the count of words taken, and the driver
has already picked the word at the count, so the next job alone starts
drawing four words before the count and every later word can be replaced.
By the draw order of the interface specification, SIGN and KEYGEN take one
draw mod n, one word of lambda and one draw mod p, ECDH takes the last two,
and every zero draw takes a new one. Each directed test therefore starts
with an ECDH, whose words are taken already, and places the words of every
later job before the first one is submitted. Each SIGN and KEYGEN must draw
its value at the planned offset, which also checks the count of words taken
by the job before it.

A monitor searches every ``m_axi`` write beat, across beat edges, and every
``s_axil`` read word for the words of every key ever stored, and fails on a
hit. It leaves out 64-bit words with fewer than 12 or more than 52 set bits
(and 32-bit halves with fewer than 8 or more than 24), because words such as
1 occur in tags and record fields.

``test-top-f`` runs these tests on fixed seeds with curves up to 256 bits,
and then every build V test of ``test-top`` on ``isk_top_f`` under the same
names. ``test-top-long`` also runs ``test-top-long-f``: the keyed tests on
the curves above 256 bits and the long build V runs, on ``isk_top_f``.

====================  =========================================================
Test                  What it checks
====================  =========================================================
``keyed``             SIGN, ECDH and KEYGEN alone on secp160r1, secp256k1,
                      P-256, brainpoolP256r1 (``test-top-f``), P-384,
                      brainpoolP384r1, brainpoolP512r1 and P-521
                      (``test-top-long-f``), one curve per part: keys 1 and
                      n - 1, a random key and one padded to nine words; digests
                      of n's length, 20, 64 and 80 bytes, so also longer than n
                      where n's length is not a byte multiple; peer keys off
                      the curve, out of range, too wide and padded; KEYGEN,
                      then SIGN and ECDH with the new key
``keyed_random``      keyed jobs mixed with verifications and raw commands on
                      three rings, with bus backpressure and short s_rng pauses
``key_slots``         a key in every slot (1, n - 1, padded, random), then SIGN
                      and ECDH with each; ``KEY_VALID``
``key_errors``        every malformed message kind with the reason, count and
                      slot of ``KEY_STATUS``, the slot keeping its key, a good
                      message right behind each, ``CLEAR``, the count
                      saturating at 255, KEY_EMPTY and KEY_INVALID (zero, n, a
                      word above n's words, a P-521 key on P-256), a keyed job
                      on an invalid context
``key_zeroize``       ``ZEROIZE`` in the middle of a message (the message is
                      discarded with no ``KEY_STATUS`` record, the next one is
                      kept), then with SIGN, ECDH and KEYGEN in flight: each
                      completes OK with the old key or KEY_EMPTY, and only a
                      KEYGEN that completed OK may leave its slot valid
``key_zeroize_race``  ``KEY_CTRL.CLEAR`` after a dropped message and ``ZEROIZE``
                      with four slots loaded, each read at the first edge
                      after the edge e that takes the write (``KEY_STATUS``
                      and ``KEY_VALID`` before the write, ``BUSY`` clear) and
                      at the second (fields cleared, ``KEY_VALID`` 0,
                      ``BUSY`` set); then ``ZEROIZE`` with a secp160r1 key for
                      slot 6 on ``s_key`` and a key in slot 7, driven cycle
                      by cycle: messages whose words go back to back from
                      a header offered in cycle e - 1, e, e + 1 or e + 2,
                      and messages whose last word is aimed at edge e - 4 to
                      e + 2 after the rest was taken 40 cycles earlier. A message whose last word is taken
                      at edge e + 1 or earlier, or whose header is taken at
                      edge e or earlier, must leave slot 6 empty; one whose
                      header is taken at edge e + 2 or later must be kept; a
                      header taken at edge e + 1 may go either way. Slot 7 is
                      erased, ``KEY_STATUS`` has no record, and a SIGN with
                      slot 6 completes OK with a kept key and KEY_EMPTY
                      otherwise
``key_reset``         reset in the middle of a message and of keyed traffic,
                      then a ``KEY_STATUS`` read, an ``s_key`` message and
                      ``s_rng`` words offered from the first cycles after
                      reset: the read is taken at once with ``BUSY`` set,
                      ``s_key`` takes no word while ``BUSY`` reads set and
                      takes one within 200 cycles, and the message is kept
``rng_pause``         with ``s_rng`` stopped, SIGN and KEYGEN wait while
                      verifications on another ring complete; then pauses of
                      2,000 to 20,000 cycles under traffic, and single jobs
                      checked against the entropy
``rng_abort``         with ``s_rng`` stopped, two SIGN and a KEYGEN wait for
                      entropy, and an abort of their ring completes them with
                      ABORTED while ``s_rng`` stays stopped; then SIGN and
                      KEYGEN run again with entropy
``pmul_even``         raw k P, s P + t Q, P + Q and 2 P on random curves of
                      even order over the primes of secp256k1 and P-256,
                      against OpenSSL, on the variable-time path
``sign_redraw``       on P-256 and on a copy of P-256 whose generator is
                      (0, sqrt(b)), which has order n because the group has
                      prime order: an ECDH, then a SIGN on the copy with the
                      nonces 1 and n - 1, which both give r = 0, that must sign
                      with the third draw, then a SIGN on P-256 whose digest is
                      -r d mod n for a chosen nonce, so that s = 0, that must
                      sign with the second draw
``blind_even``        on secp256k1, blinded scalars that are even before the
                      engine adds n: ECDH with a key of the parity of lambda,
                      SIGN with an odd nonce and an odd lambda, ECDH with an
                      even key and lambda 0, SIGN with an even nonce and
                      lambda 0, ECDH and KEYGEN with an odd key and lambda
                      2^64 - 1, then SIGN with the generated key. Z draws zero
                      once after three of the chosen lambdas, so the offset of
                      the next nonce shows that lambda was taken before Z.
``keyed_operands``    ECDH on P-256 with the peer keys (0, 0) (NOT_ON_CURVE),
                      one zero byte (RANGE, odd length), no bytes (RANGE or
                      NOT_ON_CURVE), off the curve and out of range; SIGN on
                      secp160r1, whose n has 161 bits, with digests whose
                      leftmost 161 bits are n (e = 0), n + 1 (e = 1) and all
                      ones (64 bytes), and a 20-byte digest of all ones, which
                      is not shifted
``ecdh_even_order``   ECDH on the P-256 curve of even order of
                      ``even_order_verify``, whose group order is not
                      certainly n: a peer of order n gives x(d Q); peers of
                      order 2, 4, 2n and 4n complete with SUBGROUP; a peer
                      of order 2n with an empty slot gives SUBGROUP or
                      KEY_EMPTY, with the key n SUBGROUP or KEY_INVALID, and
                      with the key n - 1 SUBGROUP. Each SUBGROUP job runs
                      with the entropy queue full and ``s_rng`` offering a
                      word, and takes no word. Then KEY_CHECK of a peer of
                      order 4n, raw k T for T of order two and an odd k,
                      SIGN, KEYGEN and SIGN with the new key on the same
                      curve, and ECDH on P-256 for comparison
``kill_entropy``      ``s_rng`` is stopped, and before every keyed job the
                      driver offers single words until one stays offered
                      for 200 cycles, so the four-word queue is full and one
                      more word waits on the port. A job can then take at
                      most 5 words, and ``s_rng`` takes a word only when a
                      job draws. The words that refill the queue after the
                      job, added to those taken during it, count the words
                      the job drew. A SIGN aborted after 20,000 cycles must
                      complete with ABORTED having taken all 5 words. SIGN
                      needs 11 words, so it was waiting for entropy when it
                      was aborted, and the refill shows that it took no word
                      after the abort. Then a SIGN and an ECDH whose operand
                      read is held for 5,000 cycles and answered with SLVERR
                      or DECERR, and a SIGN and an ECDH whose read fails at
                      once, must each complete with BUS_ERROR within 400,000
                      cycles and leave the result buffer untouched, and SIGN
                      with an empty slot and with the key n and ECDH with a
                      peer off the curve and with an empty slot must
                      complete with their status. The words each of these
                      jobs took are printed (none in this design, see the
                      README's known issues). Once ``s_rng`` resumes, SIGN,
                      KEYGEN, ECDH and a SIGN with the new key are checked
                      against the entropy
``keyed_composite``   A twist of secp160k1 whose n of 160 bits is odd and
                      composite (smallest factor 2521) and is the order of G,
                      which the model finds from secp160k1's parameters.
                      CTX_LOAD must make the context VALID. SIGN runs with a
                      random key, 1, n - 1 and n / 2521, and with a forced
                      nonce that is a multiple of 2521, and each s is
                      recomputed as k^(n - 2) (e + r d) from the drawn nonce.
                      VERIFY of one result must give the answer of
                      ``ECDSA_do_verify``. ECDH runs with each key and gives
                      INFINITY for the key n / 2521 with a peer that is a
                      multiple of 2521 G, and NOT_ON_CURVE for a peer off the
                      curve. The key n gives KEY_INVALID. KEYGEN is followed by
                      SIGN and ECDH with the new key. Every descriptor must
                      have exactly one record, and none may stay accepted.
====================  =========================================================

An operand cannot encode the point at infinity. The peer keys of
``keyed_operands`` are the nearest encodings (one zero byte is the SEC 1
form of infinity). The interface specification does not say whether an
empty point operand is malformed or (0, 0), so either status is taken.

The model predicts SUBGROUP for an ECDH whose peer passes the range and
curve checks on a context without the order record when n Q is not at
infinity. When the slot is also empty or its key invalid, the descriptor has
two faults and either status is taken, because the interface specification
leaves the choice free. DECOMPRESS of an x whose y is zero returns (x, 0)
for both root choices.

Constant time
~~~~~~~~~~~~~

``make ct`` runs SIGN, ECDH and KEYGEN on secp256k1, P-256, P-384, P-521,
brainpoolP256r1, brainpoolP384r1 and brainpoolP512r1 (``CT_CURVES`` and
``CT_OPS`` choose) on a lean build F simulator, ``make ct-sim``
(``build/top/ctlean/Vtb``, or the folder ``CT_LEAN`` names). It is built
from the same RTL and testbench with ``+define+ISK_CT_PROBE``, compiled with
the settings that `Simulator speed`_ chooses, and it binds the core result
checker, the secret-register checker, the key store checker and the port
checker of ``isk_top_chk``. The protocol checkers of the other units are
left out. Every SIGN, ECDH and KEYGEN result is still checked against the
reference model, and the leak monitor still searches every write beat and
register read for the keys.

Each curve and operation shares ``CT_KEYS`` keys (1,000) among ``CT_SHARDS``
simulations. Shard i uses seed ``CT_SEED`` + i (1000 + i) and runs its share
of the keys, one more job for the repeat of the second job's data, and the
forced redraws of SIGN and KEYGEN; ``CT_SHARD=i`` runs only that shard and
``CT_N`` sets the job count directly. Each job runs alone with a new random
key (SIGN, ECDH) and new entropy, with the bus model, register driver and
both streams at full speed, the bus model answering reads and write
responses oldest first, and every buffer at the same alignment. For every
job the probe records each micro-op the sequencer issues on its MUL, ALU and
AUX ports (operation, registers, immediate, port) with its cycle from the
job's first issue. The pick bit of a SEL (imm[8]) is left out, because the
sequencer writes the resolved condition there. The probe also takes the
cycle of the job's start handshake on the sequencer's start port
(``s_start_valid`` and ``s_start_ready``) and of its ``m_job_done_valid``
report, by hierarchical reference to the ports of ``u_core.u_seq``. All jobs
of one shard must show the same cycles from first to last issue, the same
cycles from start to done, the same cycles from descriptor fetch to record
write and the same hash of the micro-op record. On a difference the run
prints the first micro-op where the record departs from the first job's,
with its neighbours.

The first two SIGN or KEYGEN jobs give the number of entropy words a job
takes, and every later job must draw its nonce or key at the offset that
count predicts. Every ``CT_REDRAW`` jobs (50 by default) the driver places
words that reduce to zero mod n at the next job's predicted offset. The
model reports that job as a redraw, and its cycles are kept apart. The
fourth job repeats the second job's key, operand and entropy words. When
the two agree but differ from other jobs, the difference may still come
from state that the engine carries from one job to the next and that
repeats every second job, so the run names the first differing micro-op
rather than a cause.

A passing shard writes ``dv/ct/results/<curve>.<operation>.<shard>.txt``.
Its first line names the make command that reproduces it, the simulator and
the tree hash of ``rtl/`` (``git rev-parse HEAD:rtl``, marked ``-modified``
when ``rtl/`` differs from the commit). Each further line is one job:

==========  ==============================================================
Column      Meaning
==========  ==============================================================
curve       the curve's OpenSSL name
operation   sign, ecdh or keygen
seed        the shard's seed
job         the job's index in the shard
cycles      cycles from the job's first to its last issued micro-op
seq         cycles from the job's start handshake to its job-done report
            at the sequencer's ports
hash        the hash of its micro-op record
kind        key, repeat (job 3) or redraw, and in a directed set the case
            name
==========  ==============================================================

The ct test prints a line per job (``ct <curve> <operation> job <j>:
<cycles> cycles, <e2e> from fetch to record, <seq> from start to done, hash
<hash>``), and the result file takes its figures from that line. Result
files written before the ``seq`` column existed are rejected by ``make
ct-report`` and must be run again.

``make ct-report`` reads every file in ``dv/ct/results`` and prints, per
curve and operation, the keys run against ``CT_KEYS``, the shards found,
the directed cases, both cycle figures, the redraws kept apart and the RTL.
It fails when any curve and operation of ``CT_CURVES`` x ``CT_OPS`` has no
shard results or no directed set, on fewer random keys than ``CT_KEYS``, a
missing shard, shards of different ``CT_SHARDS``, shards and directed set on
different RTL, a result from another tree than ``CT_REPORT_RTL`` (release 1.0's
tree unless given) or from a modified or unknown one, a shared seed, a job (random or directed)
whose cycles, start-to-done cycles or hash differ from the others of its
curve and operation, or a line it cannot parse.

``ct-short`` runs P-256 with 5 jobs per operation in the CI (``make
test``), on the build F simulator with every checker (``build/top/simf/Vtb``,
which carries the issue probe) and
seed 1, the fifth with a forced redraw. Each constant-time job on a 256-bit
curve takes hundreds of thousands of cycles, so the full ``make ct`` is
meant to be sharded over many machines.

``make ct`` sets ``+CT_MIX`` to ``CT_MIX`` (2 by default, and 0 in
``ct-short``). With ``+CT_MIX=N`` every job after the first runs after N public jobs on
rings 1 to 3: VERIFY (valid, invalid, at infinity, key off the curve),
KEY_CHECK, DECOMPRESS and raw field and point commands on three other named
curves of up to 256 bits, and field commands and single point steps on the
keyed context and on a random curve over the keyed prime, under random bus
timing. The mix is drained and the bus set back to full speed in order
before the keyed job starts. The first job runs on an otherwise idle engine,
so every compared job is held to the cycles and micro-ops of a job with no
mix before it.

``ct`` does not force a blinded scalar that is even before the engine adds
n. About half of its random jobs take that path, and ``blind_even`` forces
it.

Directed sets
^^^^^^^^^^^^^

``make ct-directed`` (or ``make ct CT_DIRECTED=1``) runs the directed set
of every curve and operation of ``CT_CURVES`` x ``CT_OPS``, one simulation
each and ``JOBS`` at a time, and writes
``dv/ct/results/<curve>.<operation>.directed.txt`` in the shard format. The
cases of a curve are in ``dv/tests/cases/ct_<curve>.txt`` (``CT_CASES``
names another folder), one line per job, and the header of each file
describes its columns. ``dv/ct/ct_cases.py`` writes these files from the
curve parameters that ``openssl ecparam -param_enc explicit`` gives, so you
run ``python3 dv/ct/ct_cases.py`` again rather than edit them. The script
checks every recoding case against the recoding rule of the
micro-architecture guide before it writes the case.

The ct test reads the file that ``+CT_CASES`` names. It runs one job with
random data, which is the reference, and then one job per case of its
operation, each after ``CT_MIX`` public jobs. A case gives the key for
``s_key``, the words of the SIGN nonce draw or the KEYGEN key draw, lambda
and the ECDH peer, and a value left out is random. The entropy queue holds
the first words of a job before the job starts, so the test places each
case's words while the job before it waits to start. It waits until the
queue is full, takes the offset of the oldest queued word as that job's
first draw, and places the next case at that offset plus the words the job
takes. The run fails when a job starts drawing anywhere other than where
its case was placed, when a SIGN or KEYGEN draws its scalar at an offset
other than the case's draw (the model matches the signature or Q against
each draw), or when a case that asks for a zero draw shows no redraw or
another case does. Every result is checked against the reference model, and
every job apart from the redraw must show the cycles, start-to-done cycles
and micro-op hash of the reference job and of the random shards. The leak
monitor searches for every case key except those that the case file marks
public, the keys 1, 2, n - 1, n - 2 and floor(n/2). Public results of the
mix can carry the same bytes (a mod-n subtraction from zero gives n - 1),
and the monitor reported such results as leaks when it searched for them.

Each digit of the regular recoding is odd, so no digit is zero. A window
whose bits are all zero gives the most negative digit, 1 - 2^w, and a
window of all ones gives 2^w - 1. The top window is the highest one whose
bits all lie below bit bitlen(n) + 63, so that lambda below 2^64 reaches
each of its values. The cases are these, with w = 5 for SIGN and KEYGEN
and w = 3 for ECDH:

============================================  ============  ========================================
Case                                          Operations    Data
============================================  ============  ========================================
``key_<v>``                                   SIGN          key d = v, for v of ``one`` (1), ``two``
                                                            (2), ``n_minus_1``, ``n_minus_2`` and
                                                            ``half_n`` (floor(n/2))
``nonce_<v>`` (SIGN), ``key_<v>``             all           scalar v, random lambda
``<case>_lambda_zero``                        all           the same scalar with lambda 0
``lambda_ones``                               all           lambda 2^64 - 1, random scalar
``lambda_ones_n_minus_1``                     all           lambda 2^64 - 1 and scalar n - 1, the
                                                            largest blinded scalar
``recode_bottom_min``, ``recode_bottom_max``  all           window 0 all zeros or all ones
``recode_top_min``, ``recode_top_max``        all           top window all zeros or all ones, every
                                                            bit above it zero
``recode_run_min``, ``recode_run_max``        all           every window up to the top one all zeros
                                                            or all ones
``peer_g``, ``peer_minus_g``, ``peer_2g``     ECDH          peer G, -G or 2G, random key
``redraw``                                    SIGN, KEYGEN  a draw that reduces to zero, then a
                                                            random draw. The job is a redraw and its
                                                            cycles are kept apart.
============================================  ============  ========================================

MODEXP
^^^^^^

``make ct-rsa`` runs the ``ct_modexp`` test on the same lean simulator. A
run takes one length of m (``+CT_BITS``, from ``CT_RSA_BITS``) and
``+CT_N`` jobs, each with a new odd m of that length whose top bit is set,
a b below m and an e of m's length whose top bit is set, all from the
reference model. Ring 0 is a long ring with an in-flight limit of one, and
the bus, register driver and streams run as in ``make ct``. Every job runs
through the task that ``modexp_ct`` uses to time a job on the bus, with the
probe on. Every result is checked against the reference model, which takes
build F's result from ``BN_mod_exp_mont_consttime``, and the leak monitor
searches every write beat for each exponent.

The probe records a long micro-op on the MUL port with its operation, lane,
long context and immediate, so that the hash tells LMUL, LCOPY and the
moves apart. The first source of an LMUL is recorded as 0xFF when it names
a table entry (v3 to v18), because the index mode fills in the entry from
the exponent's digit and the lane reads every entry in the same cycles.
The microcode checks of ``make test-ucode`` keep the index mode in the
traced word instead. Short products are recorded as before, so the
elliptic-curve hashes do not change.

Each job gives five figures. Jobs of one effective exponent length must
agree on the cycles from the job's last read beat to its first result write
and on the hash of the micro-ops issued after that beat, their cycles
counted from it. Jobs whose exponents also have the same byte length must
agree on the cycles from descriptor fetch to record write, the cycles from
start to done and the hash of the whole record. The first job of each
length is the reference. A job that differs fails the run, and one whose
whole record differs also prints the first differing micro-op.

With ``+CT_CASES`` the jobs after the first take the exponents of that
length from ``dv/tests/cases/ct_modexp.txt``, each with a new m and b. A
line gives the length of m, the effective length of e, the case name and e
as runs of bytes, and the file's header says which group each case joins.
The run fails on a line it cannot parse or on an exponent whose effective
length differs from its line's. The cases are these:

========================  ==================================================
Case                      Exponent
========================  ==================================================
``all_zero``              every byte zero, m's length
``all_one``               every byte 0xFF, m's length
``top_bit``               only the top bit set, m's length
``bottom_bit``            only bit 0 set, m's length
``leading_zero_byte``     one zero byte, then random bytes, m's length
``leading_zeros``         half the bytes zero, then random bytes
``random_512``            512 random bytes
``all_one_512``           512 bytes of 0xFF
``zeros_8_above_512``     8 zero bytes above 512 random bytes (520 bytes)
``zeros_88_above_512``    88 zero bytes above 512 random bytes (600 bytes)
========================  ==================================================

Simulator speed
^^^^^^^^^^^^^^^

``make ct-speed`` builds the lean simulator of the current settings afresh
with ccache off, prints the build time, and runs a P-256 SIGN shard of three
jobs and a P-521 SIGN shard of one job on it (``CT_SPEED_RUNS``). Each shard
prints its simulated cycles, the CPU seconds of the simulator process (user
plus system, from ``/usr/bin/time``) and their ratio. CPU seconds rather than
wall-clock time are compared because the machine is shared. The rows below
were measured on one 8-core machine whose load average stayed between 10 and
13 from other work, each with ``JOBS=2`` and its own ``CT_LEAN`` folder.

A key costs about 280,000 simulated cycles at 256 bits, which is the mean
interval between the starts of consecutive P-256 SIGN jobs of ``make
ct-directed``, including the two public jobs of the mix. At 521 bits it costs
about 2,120,000 cycles, which is the 2,055,201 cycles from the start of the
P-521 SIGN job to the end of its shard plus an estimate of 60,000 for the
mix. Keys per core-hour are 3,600 times the cycles per CPU second divided by
these costs.

====================  ===================================  =======  ==========  ==========  ===========
Setting               Command                              Build s  P-256       P-521       Keys per
                                                                    cycles per  cycles per  core-hour,
                                                                    CPU s       CPU s       256 / 521
====================  ===================================  =======  ==========  ==========  ===========
-O1                   ``make ct-speed CT_OPT=-O1           157      13,596      14,148      175 / 24
                      CT_PGO=0``
-O2                   ``make ct-speed CT_OPT=-O2           193      15,213      15,566      196 / 26
                      CT_PGO=0``
-O3                   ``make ct-speed CT_OPT=-O3           263      17,291      17,719      222 / 30
                      CT_PGO=0``
-O3, 2 threads        ``make ct-speed CT_OPT=-O3           168      10,330      12,682      133 / 22
                      CT_THREADS=2 CT_PGO=0``
-O3, 4 threads        ``make ct-speed CT_OPT=-O3           156      1,475       not run     19 / -
                      CT_THREADS=4 CT_PGO=0``
-O3 with gcc PGO      ``make ct-speed``                    503      28,667      28,550      369 / 48
====================  ===================================  =======  ==========  ==========  ===========

The build time of the PGO row includes the instrumented build and its
profile shard. The PGO row ran on the committed testbench with the default
settings. The other rows ran on the testbench before the directed sets were
added, whose code a random shard does not reach. An earlier PGO build of
that testbench gave 27,943 and 28,104 cycles per CPU second.

``--threads`` spends more CPU time per simulated cycle than one thread, and
on the loaded machine four threads spun waiting for each other. Its P-521
shard was stopped after the P-256 shard had shown 1,475 cycles per CPU
second. A threaded shard also needs more than one core, so seven shards at
a time do not fit on eight cores.

``make ct`` therefore builds with ``CT_OPT=-O3`` and ``CT_PGO=1`` by
default. The profile shard runs P-256 SIGN only, and the P-521 shard shows
the same gain on a curve the profile did not see. Verilator's own
``--prof-pgo`` profile schedules threads and was written empty for the
one-thread model, so ``CT_PGO=1`` uses it only together with
``CT_THREADS``. Feeding gcc a profile taken from a ``--prof-pgo`` build
fails, because gcc finds the generated code changed and rejects the profile
as out of date.

A gprof profile of the -O3 simulator without PGO was taken with ``make
ct-speed CT_OPT=-O3 CT_PGO=0 "CT_LEAN_EXTRA=--prof-cfuncs -CFLAGS -pg
-LDFLAGS -pg" CT_SPEED_RUNS=prime256v1:2``, then ``gprof`` and
``verilator_profcfunc`` on the ``gmon.out`` of the run. The installed
Verilator adds no ``-pg`` for ``--prof-cfuncs`` by itself, so the flags are
given. Of the 72.7 sampled seconds, 67% fell in Verilator's common
evaluation code, which merges the sequential logic of many modules and names
none of them (``eval_body__nba__0`` alone took 33%). Of the time that names
a module, the multiplier's partial-product tree ``isk_mmul_tree`` took 26%,
the sequencer's issue window ``isk_seq_window`` 8%, ``isk_mmul_lane``,
``isk_mmul_out`` and ``isk_mmul_array`` 7% together, and ``isk_seq_job``
2%. The testbench classes, the model calls and the checkers took about 6%
together, and Verilator's scheduling of the timed testbench processes about
5%.

A run of 1,000 keys for each operation on secp256k1, P-256 and
brainpoolP256r1 and of 100 keys for each operation on P-384, P-521,
brainpoolP384r1 and brainpoolP512r1, with the directed sets of all seven
curves, takes about 44 core-hours with the default settings (against 72 at
-O3 and 91 at -O1). This estimate takes shards of 100 keys at 256 bits and
of 25 keys on the wider curves, the redraw and repeat jobs, each shard's
context and mix set-up, and the cycle counts of the present results. Seven
shards at a time on an 8-core machine finish such a run in about 6.5 hours.

Status
~~~~~~

``make top-tb-stub-f`` builds the testbench against a port-only
``isk_top_f`` made from the ports of the interface specification. The cases depend on these design parts:

=====================================  =======================================
Cases                                  Design parts
=====================================  =======================================
``key_slots``, ``key_errors``,         the key unit (``isk_key``), the key
``key_zeroize``, ``key_reset``         registers of ``isk_regs``
``keyed``, ``keyed_random``, ``ct``,   the key unit, the entropy queue, RND
``sign_redraw``, ``blind_even``,       and SCAL BLIND of ``isk_scal``, the
``keyed_operands``                     SIGN, ECDH and KEYGEN microcode
``ecdh_even_order``                    CTX_LOAD's group-order record and
                                       ECDH's n Q check
``rng_pause``                          the entropy queue and the microcode
``rng_abort``                          the kill of ``isk_scal``, the abort of
                                       ``isk_ring`` and ``isk_seq``
``kill_entropy``                       the end of an entropy wait on an
                                       abort, and the entropy that failing
                                       keyed jobs take
``pmul_even``, build V tests on F      ``isk_top_f`` and ``rtl/isk_f.f``
=====================================  =======================================

Cover points
------------

``make coverage`` builds the unit tests and both top-level testbenches with
Verilator's line and user coverage, in ``build/cov`` apart from the normal
simulators, runs every unit test that simulates RTL (all but
``test-ucode``) and the top-level runs of ``test-top`` and ``test-top-f``,
and merges the data. You shorten the top-level lists with
``COV_TOP_V_RUNS`` and ``COV_TOP_F_RUNS``. The build F testbench also runs
the build V tests, so a run list for ``isk_top_f`` alone (``COV_TOP_V_RUNS``
empty) reaches every module except the build V branches of the sequencer and
scalar unit, which their build V unit tests cover. The report gives line and
branch coverage of each module in ``rtl/``, the hits of each cover point
below, from the top-level runs and from the unit tests apart, and the runs
that hit each point. A line counts as code when it lies in a line or branch
point of Verilator, and as hit when any point on it counted. Each arm of an
if, case or conditional operator is one branch.

The target fails when a run fails, a run leaves no coverage data or no ROM
trace, a module has no data, line or branch coverage of ``rtl/`` is below
90%, a cover point is never hit and is not listed in
``dv/cov/cover_misses.txt``, a listed miss is hit, or the ROM word report
fails. ``dv/cov/exclusions.txt`` lists the code that no test can reach by
design, each range with its reason. It also takes out the two generated
files, the microcode ROM and its entry table, whose case arms are microcode
words rather than logic. Those are measured as words instead (see Microcode
words below).

The cover points are ``cover property`` statements in the bound checkers:

===============================  ============================================  ===================
Cover point                      What it shows                                 Checker
===============================  ============================================  ===================
``cov_slots_all_busy``           all 16 job slots busy at once                 ``isk_ring_chk``
``cov_levels_both_waiting``      rings of both priority levels eligible for    ``isk_ring_chk``
                                 a fetch in one cycle
``cov_ring_wrap``                a completion record at a ring's last index,   ``isk_ring_chk``
                                 so the next one wraps
``cov_abort_in_flight``          an abort or failing status that kills         ``isk_ring_chk``
                                 started jobs
``cover_long_wait``              job 0 waiting 8 grants or more for the MUL    ``isk_seq_chk``
                                 port
``cov_issue_all_ports``          the sequencer issuing on MUL, ALU and AUX in  ``isk_seq_chk``
                                 one cycle
``cov_lanes_all_busy``           all four multiplier lanes busy in one cycle   ``isk_mmul_pool_chk``
``cov_bank_conflict``            two requests for one operand-memory bank in   ``isk_opm_chk``
                                 one cycle
``cov_banks_all_busy``           all four banks granted in one cycle           ``isk_opm_chk``
``cov_bus_error_read``           an SLVERR or DECERR read beat                 ``isk_top_chk``
``cov_bus_error_write``          an SLVERR or DECERR write response            ``isk_top_chk``
``cov_reads_at_limit``           8 read bursts outstanding                     ``isk_top_chk``
``cov_writes_at_limit``          4 write bursts outstanding                    ``isk_top_chk``
``cov_inval_busy``               an invalidation of a context that jobs hold   ``isk_ctx_chk``
``cov_errlog_full``              16 records in the error log                   ``isk_regs_errlog_chk``
``cov_errlog_overflow``          a record lost to a full error log             ``isk_regs_errlog_chk``
``cov_ack_meets_completion``     an acknowledgement in the cycle of a          ``isk_regs_coal_chk``
                                 completion on its ring
``cov_zeroize_mid_message``      a zeroize between the words of an ``s_key``   ``isk_key_chk``
                                 message (build F)
``cov_key_slots_full``           all 32 key slots valid (build F)              ``isk_key_chk``
``cov_rng_paused``               a job waiting 16 cycles or more for an        ``isk_scal_ent_chk``
                                 ``s_rng`` word (build F)
``cov_kill_entropy_wait``        a kill of a job while it waits for entropy    ``isk_scal_ent_chk``
                                 (build F)
===============================  ============================================  ===================

Every completion status has its own cover point in ``isk_ring_chk``, hit by
a completion record that carries it:

=============================  ======================================================
Cover point                    Status
=============================  ======================================================
``cov_status_ok``              OK
``cov_status_sig_invalid``     SIG_INVALID
``cov_status_range``           RANGE
``cov_status_not_on_curve``    NOT_ON_CURVE
``cov_status_not_square``      NOT_SQUARE
``cov_status_infinity``        INFINITY
``cov_status_ctx_invalid``     CTX_INVALID
``cov_status_ctx_busy``        CTX_BUSY, a context load refused while jobs hold the
                               context
``cov_status_ctx_param``       CTX_PARAM
``cov_status_key_empty``       KEY_EMPTY (build F)
``cov_status_bad_opcode``      BAD_OPCODE
``cov_status_desc_error``      DESC_ERROR
``cov_status_bus_error``       BUS_ERROR
``cov_status_aborted``         ABORTED
``cov_status_key_invalid``     KEY_INVALID (build F)
``cov_status_modulus``         MODULUS
=============================  ======================================================

``cov_status_modulus`` (MODULUS) is the one status that only MODEXP gives.

Long mode has the cover points below. The first six and the last five show
the sharing of lanes, regions and job slots. The ``cov_long_uop_`` points
count each long micro-op of ``doc/microarchitecture.rst`` when its unit
reports it done, and a switch (``whole``, ``one``, ``check``) where the
micro-op has one. ``cov_long_uop_nextd`` counts a NEXTD answered for a job
whose last scalar operation was an LWIN. The last column names a run of
``make coverage`` that hits the point:

=================================  ============================================  ==========================  ========================
Cover point                        Event                                         Checker                     Hit by
=================================  ============================================  ==========================  ========================
``cov_long_both_contexts``         both long contexts of one lane in a long      ``isk_mmul_long_chk``       ``modexp_sizes.1.0``
                                   product at once
``cov_long_wait_phase``            a long product waiting for a step while       ``isk_mmul_share_chk``      ``modexp_mix.1``
                                   phases 4 and 5 are held and an
                                   elliptic-curve product takes the turn
``cov_bind_wait``                  the oldest waiting BIND finding no free       ``isk_seq_bind_chk``        ``modexp_abort.1``
                                   region of its size
``cov_long_limit_reached``         ``LONG_USED`` equal to ``LONG_LIMIT`` while   ``isk_ring_chk``            ``modexp_sizes.1.0``
                                   a running long ring holds a descriptor to
                                   fetch
``cov_long_at_limit``              ``LONG_USED`` equal to ``LONG_LIMIT``         ``isk_ring_chk``            ``modexp_sizes.1.0``
``cov_long_over_limit``            ``LONG_USED`` above a lowered ``LONG_LIMIT``  ``isk_ring_chk``            ``ring.1`` (unit)
``cov_short_fetch_at_limit``       a fetch of a ring without ``LONG`` while the  ``isk_ring_chk``            ``modexp_sizes.1.0``
                                   limit is reached
``cov_two_waiters``                two jobs or more waiting to bind              ``isk_seq_bind_chk``        ``modexp_sizes.1.0``
``cov_full_table``                 all eight long contexts bound                 ``isk_seq_bind_chk``        ``modexp_sizes.1.0``
``cov_long_uop_lbind``             LBIND                                         ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lbind_whole``       LBIND with ``whole``                          ``isk_mmul_lctx_chk``       ``modexp_sizes.1.1``
``cov_long_uop_lmul``              LMUL                                          ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lmul_one``          LMUL with ``one``                             ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lrmod``             LRMOD                                         ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_ldbl``              LDBL                                          ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lcopy``             LCOPY                                         ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lcmp``              LCMP                                          ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lmvi``              LMVI                                          ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lmvi_check``        LMVI with ``check``                           ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lmvo``              LMVO                                          ``isk_mmul_lctx_chk``       ``modexp_values.1.0``
``cov_long_uop_lchk``              PRE LCHK                                      ``isk_pre_chk``             ``modexp_values.1.0``
``cov_long_uop_lwin``              SCAL LWIN handing a piece to the recoder      ``isk_scal_lwin_chk``       ``modexp_values.1.0``
``cov_long_uop_nextd``             NEXTD of a job recoded by LWIN                ``isk_scal_long_cov``       ``modexp_values.1.0``
``cov_long_uop_load``              LOAD with ``long``                            ``isk_dma_lrd_chk``         ``modexp_values.1.0``
``cov_long_uop_store``             STORE with ``long``                           ``isk_dma_lwr_chk``         ``modexp_values.1.0``
``cov_modexp_status_ok``           a MODEXP record with OK                       ``isk_ring_chk``            ``modexp_values.1.0``
``cov_modexp_status_range``        a MODEXP record with RANGE                    ``isk_ring_chk``            ``modexp_values.1.0``
``cov_modexp_status_modulus``      a MODEXP record with MODULUS                  ``isk_ring_chk``            ``modexp_values.1.0``
``cov_modexp_status_bus_error``    a MODEXP record with BUS_ERROR                ``isk_ring_chk``            ``modexp_bus_error.1``
``cov_modexp_status_aborted``      a MODEXP record with ABORTED                  ``isk_ring_chk``            ``modexp_abort.1``
=================================  ============================================  ==========================  ========================

These are the statuses that the interface gives for MODEXP. A descriptor
whose read fails ends with DESC_ERROR in a record whose opcode is zero, so
no MODEXP record carries DESC_ERROR.

The corner cases of the requirements have their own cover points in
``dv/chk/isk_cover_chk.sv``, a checker bound in the top-level testbench
alone. Five of them watch microcode branches in the sequencer's job
contexts. A branch word runs when the job's head control micro-op executes,
and its address is then one below the job's fetch address, because fetch
stops behind every control word. The checker names the branch words by
address, and ``dv/cov/isk_rom_words.py --check``, which every coverage report
runs, fails when those addresses are no longer the named words of the
assembled program. The last column names a run of ``make coverage`` that
hits the point, on ``isk_top_v`` for a build V test and on ``isk_top_f`` for
a build F test:

===============================  ==============================================  ========================
Cover point                      Case                                            Hit by
===============================  ==============================================  ========================
``cov_verify_infinity``          u1 G + u2 Q at infinity in VERIFY (the          ``verify.1.2``
                                 ``br inf, verify_invalid`` after the ladder
                                 taken)
``cov_add_equal``                P = Q in a mixed or Jacobian addition of the    ``field_raw.1.0``
                                 variable-time path (``br zero, dbl_*`` of
                                 ``madd_*`` or ``jadd_*`` taken)
``cov_add_opposite``             P = -Q in the same additions (that branch not   ``field_raw.1.0``
                                 taken, so the sum is at infinity)
``cov_verify_r_zero``            a VERIFY whose r is 0 (range check of r11)      ``verify.1.2``
``cov_verify_r_high``            a VERIFY whose r is at least n                  ``verify.1.2``
``cov_verify_s_zero``            a VERIFY whose s is 0 (range check of r14)      ``verify.1.2``
``cov_verify_s_high``            a VERIFY whose s is at least n                  ``verify.1.2``
``cov_digest_shifted``           a digest longer than n where the bit length of  ``verify.1.2``
                                 n is not a multiple of 8, so the digest is
                                 shifted
``cov_verify_off_curve``         a VERIFY public key off the curve               ``verify.1.2``
``cov_peer_off_curve``           an ECDH peer key off the curve (build F)        ``keyed_operands.1``
``cov_ctx_reload_busy``          a CTX_LOAD of a valid context while jobs hold   ``ctx_reload_busy.1``
                                 other contexts
``cov_desc_slverr``              SLVERR on a descriptor read                     ``errlog_kinds.1``
``cov_desc_decerr``              DECERR on a descriptor read                     ``errlog_kinds.1``
``cov_operand_slverr``           SLVERR on an operand read                       ``errlog_kinds.1``
``cov_operand_decerr``           DECERR on an operand read                       ``errlog_kinds.1``
``cov_result_slverr``            SLVERR on a result write                        ``errlog_kinds.1``
``cov_result_decerr``            DECERR on a result write                        ``errlog_kinds.1``
``cov_record_slverr``            SLVERR on a completion record write             ``errlog_kinds.1``
``cov_record_decerr``            DECERR on a completion record write             ``errlog_kinds.1``
``cov_ring_wrap_4096``           a completion record at index 4,095 of a ring    ``ring_wrap.1``
                                 of 4,096 descriptors
``cov_coal_count``               ``CPL`` set by a count above 1                  ``coal_count.1``
``cov_coal_timeout``             ``CPL`` set by the timer below the count        ``coal_timeout.1``
===============================  ==============================================  ========================

Of the earlier points, ``cov_zeroize_mid_message`` (an ``s_key`` message cut
by a zeroize) is hit by ``key_zeroize.1``, and ``cover_long_wait`` by
``verify.1.2``. ``dv/cov/cover_misses.txt`` lists every point that no run
hits, with the test that would reach it, and is empty today. A context
reload under traffic is hit both as a refusal (``cov_status_ctx_busy`` in
``ctx_reload_traffic.1``) and as an accepted reload of an idle valid context
while jobs hold another (``cov_ctx_reload_busy`` in ``ctx_reload_busy.1``).

Microcode words
---------------

The ROM is generated from ``rtl/ucode`` by ``tools/isk_ucasm.py``, so it is
measured as microcode. The coverage builds of the top-level testbench define
``ISK_ROM_TRACE``, under which the cover checker counts, for every ROM word,
the fetches of all job contexts and the taken and not-taken outcomes of each
BR, BRX and LOOP. Each run writes those counts to a trace file
(``+ROM_TRACE``), and ``dv/cov/isk_rom_words.py`` merges the traces of the
top-level runs into ``build/cov/rom_words.txt``. A fetched word counts as
executed. The only fetched words that do not run are the ones in the window
of a job that is killed, which then still count.

The script also follows every edge of the assembled program from the 19
entries of the entry table (both arms of each branch, and the word after
each CALL) and reports the words that no entry reaches. It fails when a run
fetches such a word or an address beyond the program.

Every one of the 2,823 words is reached from an entry. The table builds that
no program called (``qtab_body`` for each a-class and ``qtab_any``) were
removed from the microcode.

``dv/cov/rom_misses.txt`` lists the reachable words that no run of the
coverage list fetches, one address range per line with the reason. The ROM
word report fails when a reachable word is neither fetched nor listed, when
a listed word is fetched, and when a listed word is one that no entry
reaches. When you run ``make coverage`` on a different list, the listing
must change with it.

Results
-------

The default lists of ``make coverage`` are every unit run of
``COV_UNIT_RUNS`` (16, with the lane's long mode test ``mmul_long.1``),
``TOP_RUNS`` with ``verify.1.1``, ``verify.1.2``, ``field_raw.1.2``,
``field_raw.1.3``, ``even_order.1.0`` and ``modexp_pieces.1`` on
``isk_top_v`` (58 runs), and ``TOP_F_RUNS`` and ``TOP_F_V_RUNS`` with
``keyed_operands.1``, ``key_slots.1``, ``rng_pause.1`` and
``modexp_pieces.1`` on ``isk_top_f`` (25 runs). The MODEXP runs of
``TOP_RUNS`` and ``TOP_F_RUNS`` are the short-exponent runs of
``make test``, so moduli above 1,024 bits get exponents of 17 to 40 bits.
``modexp_pieces.1`` adds the words that 3-bit windows take for a second
LWIN piece: the skip of a zero top piece in build V and the next piece in
build F. ``verify.1.2`` and ``keyed_operands.1`` are runs that the
cover-point table names, ``key_slots.1`` is the only top-level run that
fills the key store, and ``rng_pause.1`` pauses the entropy input.
``field_raw.1.2`` fetches the CTX_PARAM of DECOMPRESS on a prime that is
1 mod 4, and ``field_raw.1.3`` and ``verify.1.1`` the P = ±Q words of the
mixed addition for a = 0 and of the Jacobian addition for a = -3, which no
per-change run reaches. ``even_order.1.0`` was added for the same Jacobian
words and does not reach them.

On ``rtl/`` tree 8e372444, which has MODEXP, the lists had 16 unit runs,
53 runs on ``isk_top_v`` and 26 on ``isk_top_f``. ``make coverage
COV_JOBS=4`` passed every run, and the report gave:

==========================  ============================================
Measure                     Result on 8e372444
==========================  ============================================
Lines of ``rtl/``           99.6% (5,022 of 5,041)
Branches of ``rtl/``        99.0% (2,535 of 2,561)
Cover points                89 of 89 hit, every long-mode point among
                            them, no listed misses
ROM words                   2,822 of 2,823 reachable words fetched
                            (100.0%)
ROM branch words            154 of 190 reachable ones taken both ways
==========================  ============================================

The runs took 7,090 s four at a time, on a machine shared with a layout and
constant-time shards. Each of the two sequencer unit simulators took about
95 minutes to compile with coverage, which sets most of that time. The
lists were those of ``rtl/`` tree 8e372444 as released, so
``coal_read_edges.1``, which ``TOP_RUNS`` gained later, is not among them.
The module with the lowest branch figure is ``isk_seq_decode`` (26 of 29).
Its misses and those of the DMA's long load and store engines
(``isk_dma_lrd`` 91 of 97, ``isk_dma_lwr`` 121 of 125) are arms that the
lists do not reach, and every module is above 89%.

On release 1.0's tree e3a6b531 the lists had 15 unit runs, 36 runs on
``isk_top_v`` and 17 on ``isk_top_f``. Every run passed, and the report
gave:

==========================  ============================================
Measure                     Result
==========================  ============================================
Lines of ``rtl/``           99.7% (3,760 of 3,773)
Branches of ``rtl/``        99.1% (1,739 of 1,755)
Cover points                58 of 58 hit, no listed misses
ROM words                   2,703 of 2,704 reachable words fetched (100.0%)
ROM branch words            135 of 168 reachable ones taken both ways
==========================  ============================================

These figures are from ``rtl/`` tree e3a6b531. The runs took 8,341 s, two at
a time with ``COV_JOBS=2``, on a machine shared with a layout, a synthesis
and long simulations. ``bus_error.1`` then ran again on a rebuilt
``isk_top_v`` after its result write error was given both responses, because
``cov_result_slverr`` had been hit only by the response that
``errlog_kinds.1`` draws at random. The report was then made with
``make coverage-report`` over the whole list. ``keyed_composite.1`` fetches
ECDH's INFINITY word (``ecdh_infinity``), because its context has a
composite n.

The reachable words that no run fetches are listed in
``dv/cov/rom_misses.txt``:

===========  ==================  ================================================
Words        Routine             Reason
===========  ==================  ================================================
1307         ``verify_result``   SIG_INVALID after the check of x - n, which
                                 needs an invalid signature whose r is at least
                                 p - 2n and below p - n on a curve with n < p.
                                 On the named curves p - n is at most about
                                 2 sqrt(p), and no verify class draws so small
                                 an r.
===========  ==================  ================================================

``build/cov/rom_words.txt`` lists every such word with its source line, and
every branch word seen with one outcome only.
