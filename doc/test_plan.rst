Test plan
=========

You run every test below with ``make test``; each prints its progress and a
final line of passed and failed checks. Expected values come from the
OpenSSL reference functions in ``dv/model`` or from independent models in
the testbenches, never from the design. Every unit checker in ``dv/chk`` is
bound in its unit test and again in the top-level runs.

Unit tests
----------

=============  ================================================================
Target         What it checks
=============  ================================================================
test-mmul      Montgomery products at every modulus width from 160 to 521 bits
               and for the named curves' p and n, against OpenSSL; results
               below the modulus; steps per product; interleaving from many
               jobs with operand-memory backpressure; a context reload with a
               new load generation; adjacent destinations
test-alu       every ALU operation and its flags at every word count
test-opm       20 random requesters: nothing lost, duplicated or reordered,
               read-after-write data, bounded waits, scoreboard events
test-seq       hazards (two readers then a writer, a held operand read),
               flag and digit-stream waits, index modes including a digit
               read behind an older index user, kill and drain, start
               rejects and context races, issue rate, bounded grants
test-scal      wNAF and fixed-window recoding, digest truncation for 20- to
               80-byte digests, r and s range checks
test-pre       m', R mod m, bit length and rejections for every width
test-ctx       context states, reference counts, invalidation, CLD and CST
test-dma       loads and stores of every length and alignment, digests,
               descriptor fetch, completion writes, SLVERR and DECERR;
               loads and stores that cross a 4 KB boundary from every
               offset up to 96 bytes before it, where every AR and AW must
               start at the next beat and run to the end of the operand,
               16 beats or the page end, whichever comes first
test-ring      ring order and exactly-once completion, the CTX_LOAD fence,
               aborts with slow descriptor reads, priority and weights,
               descriptor and completion errors
test-regs      reset values, access semantics, clamps, interrupts, reset in
               mid-transfer and an access in the first cycle after reset
test-ucode     the microcode on an instruction-level model: context loads
               with the G table checked, verifications including forged and
               degenerate cases, raw field and point commands; raw point
               commands on curves of even order over each named prime (a = 0,
               -3 and random, b = -x0^3 - a x0) with the point T = (x0, 0) of
               order two, Q + T, 2T, T + T, k T and k (Q + T) for even and odd
               k, and s P + t Q mixes of them
=============  ================================================================

Top-level tests
---------------

``test-top`` runs the class-based testbench on fixed seeds against
``isk_top_v`` with curves up to 256 bits. ``test-top-long`` runs the same
tests on the wider curves. The tests are ``reg_reset``, ``reg_access``,
``reset_first_cycle``, ``ctx_load``, ``verify``, ``ring_order``,
``ctx_inval``, ``ctx_fence``, ``ctx_reload_traffic``, ``abort``,
``abort_desc_read``, ``desc_error``, ``bus_error``, ``ctx_load_killed``,
``field_raw``, ``even_order``, ``reset_traffic`` and ``random``. A result
checker bound in the core recomputes every multiplier and ALU result from the
operands at issue and checks every digit the scalar unit returns.

``even_order`` loads three curves of even order (a = 0, -3 and random) over
each of secp160r1's, secp224r1's, secp256k1's and P-256's primes, one prime
per part, and runs PADD, PDBL, PMUL and PMUL2 with P = Q = T, with P = kG + T
and Q = T, and with P = T and Q = kG + T, where T has order two. The
reference model computes the results on a group with no order set.

Proofs and mutants
------------------

``make formal`` proves ring order, exactly-once completion and slot safety
for two rings and four slots by induction, the bounded grant of the issue
arbiters, and the equivalence of the surviving mutants.

``make formal-mmul`` checks one multiplier lane built with 8-bit words, one
word per chunk and two-word moduli, so R is 2^16. The harness issues one
multiplication after reset, serves the operand reads three cycles and the
modulus two cycles after their grants, with free values on the buses at any
other time, and takes the result write. Its tasks are these:

=======  ====================================================================
Task     What it shows
=======  ====================================================================
digit    with m m' = -1 mod 2^8, t + m (t m' mod 2^8) = 0 mod 2^8 for every
         8-bit t, m and m'
array    the two rows that leave the array's tree sum to x y with no carry
         out, for any x and y, by induction at depth 4
control  bounded at 67 steps, for any a, b, m and sources: the reads name the
         issued slot and sources, the result goes to the issued slot and
         register in two beats, and the final write comes at most 64 cycles
         after the issue (58 for a square)
cover    the final write of a square and of a product
lane     bounded at 67 steps, for any odd two-word m with its m' and any
         a, b < m: each step's words, each accumulator value, each dropped
         low word, and result R + c m R = a b + q m with c of 0 or 1 and q
         the lane's quotient words, with result < m, which for odd m is
         result = a b R^-1 mod m; it takes the digit and array results as
         assumptions
=======  ====================================================================

The ``lane`` task does not finish within its 420-second limit with
bitwuzla, which stops at step 38, the first dropped low word, so
``formal-mmul`` fails and is listed in ``dv/known_failures.txt``. Runs with
one fixed modulus (257 or 0xFFF1) or with m below 2^9 were stopped after two
to eight minutes without a result, so no reduced modulus set is proved.

The multiplier unit test asserts the same product property in simulation,
as result R mod m = a b mod m with result < m, for every result at 64-bit
words and every width from 160 to 521 bits. ``make mutants``
applies the 30 one-line faults of ``dv/mutants/mutants.tsv`` to copies of the
tree and runs each against its unit test.

Planned for build F
-------------------

These cases join the plan with build F:

- A zeroize command during an s_key message: the slot ends empty, and a key
  written wholly after the command is kept.
- A zeroize during key generation traffic.
- Raw k P on a curve whose n is not the order of P returns the same point as
  build V.
- Sign, ECDH and key generation take identical cycle counts over 1,000
  random keys and nonces per curve, with an even blinded scalar forced in a
  directed case.
