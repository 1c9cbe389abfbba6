Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the cycle and storage budgets. A second review
of the plan against the requirements followed. Each row below is one fault
that was shown with a failing case, the fix now in the design, and the test
or run that covers it. Severity is high when the fault corrupts a result,
accepts an invalid signature, hangs or misses a required target. A test
named in quotes is a case, phase, program or check of that unit test as it
prints its name, where N and <curve> stand for the number or curve in the
printed name. A row says so where its test or run lies in a make target
outside the test command, ``make lint elab test formal mutants``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A branch after a compare used the previous compare's flags, so a
       signature check could flip. The same held for a digit read after a
       recoding.
     - high
     - Flag and digit-stream pending bits; control micro-ops wait on them.
     - ``test-seq`` programs "loops and calls" and "digit streams", and
       the ``branch_after_flags`` assertion of ``isk_seq_chk``
   * - 2
     - A multiplication waiting in a lane's operand buffer read a register
       that a younger ALU micro-op had already overwritten. A store held
       behind AXI backpressure had the same hazard.
     - high
     - Pending-read counts per register, cleared at the read grant; a
       writer waits for a zero count.
     - ``test-seq`` program "register hazards", whose operand reads the
       unit stubs hold back before a later micro-op writes the source
   * - 3
     - A lane reused P-256's modulus after its context was reloaded with
       secp256k1, so the load itself computed with the old p.
     - high
     - The lane's modulus tag carries the context's load generation.
     - ``test-mmul`` rounds "context reload N", and ``ctx_reload_traffic``
       and ``ctx_fence`` in ``make test-top-long``
   * - 4
     - Sixteen verifies, a CTX_LOAD and an ECDH on one ring: the load
       started while the verifies held the context and was rejected.
     - high
     - A CTX_LOAD starts only after every older job of its ring completed.
     - ``test-ring`` phase "fence" and ``ctx_fence`` in ``make test-top-long``
   * - 5
     - An abort freed a slot with its descriptor read outstanding, and the
       late beats landed in another ring's descriptor.
     - high
     - A slot is freed only after its descriptor read's last beat.
     - ``test-ring`` phase "abort", with descriptor reads outstanding, and
       ``abort_desc_read`` in ``test-top``
   * - 6
     - The digest shift ignored the digest length, so a 64-byte digest on
       P-521 was shifted by 7.
     - high
     - Shift by max(0, 8 min(L, ceil(bitlen(n)/8)) - bitlen(n)).
     - ``test-scal`` phase "DIGEST", the checks "VERIFY <curve> valid
       N-byte digest" of ``test-ucode`` (N from 20 to 80), and the 20- to
       80-byte digests of ``verify`` in ``test-top``
   * - 7
     - A CTX_LOAD and a younger verify were both fetched before the opcode
       was known, and the verify ran on the old curve.
     - high
     - The fence is enforced at job start, with jobs of a ring starting in
       ring order.
     - ``test-ring`` phase "fence" and ``ctx_fence`` in ``make test-top-long``
   * - 8
     - Same case as 3, found independently.
     - high
     - As 3.
     - As 3
   * - 9
     - r = x + p - n passed the second compare, (r + n) mod p = x, and was
       accepted although OpenSSL rejects it.
     - high
     - The second compare runs only when r + n < p, tested as r < p - n;
       with n > p an r not below p is invalid.
     - ``test-ucode`` check "VERIFY <curve> r = x + p - n" and the forged
       signatures of ``verify`` in ``test-top``
   * - 10
     - A bus error or abort during a CTX_LOAD left the context LOADING, so
       every later job failed until reset.
     - high
     - A load that ends without success leaves its context INVALID.
     - ``test-ctx`` phase "directed state sequence" (a failed load of
       context 7) and ``ctx_load_killed`` in ``test-top``
   * - 11
     - A key written by key generation during a zeroize walk stayed valid
       with zero words.
     - medium
     - Key writes wait while the walker runs.
     - ``test-key`` phase "KST during the walker", which also cuts a KST
       by a zeroize, and ``key_zeroize`` in ``test-top-f``
   * - 12
     - An even blinded scalar cannot be recoded into odd digits.
     - medium
     - Add n when even, by constant-time select.
     - ``test-scal`` phase "BLIND and NEXTD, both parities, w 3 and 5,
       and w 1, 2 and 4" (build F) and ``blind_even`` in ``make test-top-long-f``
       (SIGN, ECDH and KEYGEN with k + lambda n even)
   * - 13
     - The lane's m_i loop did not close in six phases at N <= 4.
     - high
     - m_i on a side path from the previous resolved low word.
     - ``test-mmul`` rounds "bit lengths up to N" (every length from 160
       to 521 bits), and ``make syn-lane``, outside the test command
       (positive slack at the slow corner after floorplan)
   * - 14
     - A queueing estimate gave 60% lane use at 192 bits and thin margin at
       P-256.
     - high
     - Four-entry issue window, fused small multiples, pending writes
       cleared at the write grant, the latency budget, interleaving of the
       inversion chain, ALU reads first at the operand memory banks, and
       banks offset by slot.
     - ``make perf`` (test ``perf``) and ``make perf-widths`` (test
       ``perf_width`` at every width), both outside the test command
   * - 15
     - Unpacked wNAF digits for 16 jobs needed 84 kbit against 20 kbit.
     - high
     - Packed wNAF streams of 640 bits.
     - ``test-scal`` phase "WNAF, several jobs at once", at widths up to
       521 bits
   * - 16
     - Same case as 2, found independently.
     - high
     - As 2.
     - As 2
   * - 17
     - The context-load table build needed about 75 live values against
       32 registers.
     - high
     - Batches of affine conversions, each with one inversion, stored out
       at once.
     - ``test-ucode`` checks "CTX_LOAD <curve> table", and ``ctx_load`` in
       ``test-top`` (run ``ctx_load.1.0``) and in ``make test-top-long``,
       outside the test command (the other parts and the wider curves)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - A store held behind backpressure and a multiplication both read r5;
       the multiplication's read cleared a single pending-read bit, and a
       younger write overwrote r5 before the store read it.
     - high
     - Two-bit pending-read counts; a writer waits for zero and a reader
       stalls at a full count.
     - ``test-seq`` program "register hazards" (r3 read by a held STORE
       and an MMUL, then written by a COPY)
   * - 19
     - A CTX_LOAD rejected as CTX_BUSY still decremented the context's
       count at completion, and a literal reading of the failure rule set
       an in-use context INVALID.
     - high
     - A job decrements only a reference it took, and only a load that
       started changes the context state.
     - ``test-seq`` phase "start rejects", ``test-ctx`` and
       ``ctx_reload_traffic`` in ``test-top``
   * - 20
     - On secp256k1, r + n overflows four words, so the sum wraps below p
       and a crafted r = x + 2^256 - n is accepted.
     - high
     - Compare r with p - n (stored at context load) instead of forming
       r + n.
     - ``test-ucode`` check "VERIFY secp256k1 r = x + 2^bits - n"
   * - 21
     - A zeroize during an s_key message leaves a partly erased key marked
       valid.
     - medium
     - A message in progress at zeroize is discarded to its last word
       without writing or setting valid.
     - ``test-key`` phase "zeroize in mid-message" and ``key_zeroize`` in
       ``test-top-f``
   * - 22
     - Build F's blinded k P returns (k + n) P on curves where n is not the
       order of P.
     - medium
     - Build F runs the raw k P command on the variable-time path, whose
       scalar is public.
     - ``pmul_even`` in ``make test-top-long-f`` (k P on a random curve of even order
       against OpenSSL)

Layout
------

Layout found one more fault, in the sequencer's issue loop. Its fix changes
the issue architecture and is listed in the same form.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - The issue loop ran from the port room and unit-ready registers
       through sixteen job blocks, the arbiters and the grant back to every
       job's scoreboard in one cycle. It did not close at 450 MHz in
       layout and failed by 228 ps at the slow corner. With the grant
       simply registered, a job that learned of it a cycle late could issue
       a micro-op twice or a dependent micro-op ahead of it.
     - high
     - The grant is registered at each port's arbiter (``isk_seq_issue``,
       least-recently-granted order), and the room and unit-ready hints
       are register copies, one per job. An offered micro-op stays in the
       job's hazard check until its registered grant returns, and the job
       holds it back from the offer in that cycle.
     - ``test-seq`` cases "one job on two ports", "unit busy when its
       micro-op is presented", "kill in the cycle of a grant" and "sixteen
       jobs on one port", ``make formal-issue`` (in ``make formal``), and
       ``make pnr UNIT=isk_seq PNR_SEQ_SLOTS=4``, outside the test command
       (routed flat at four slots with positive slack; the 16-slot layout
       is a known issue in the README)

MODEXP
------

The plan for modular exponentiation on the multiplier lanes was reviewed the
same way before its design work. The rows below are its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - At 2,048 bits a squaring X0 = X1² issued right after X1 = X0² read
       row 0 of X1 before the output stage had written it, and restarted
       chunk 0 of T before the previous result had been read, so both
       results were wrong.
     - high
     - A long context runs one product at a time. The next product enters
       the array after the previous result is in the store, and the output
       stage keeps the rows of m that its final subtraction needs. The
       serial tail is part of the cycle budget.
     - ``test-mmul-long`` phase "widths", which squares back to back at
       every N from 1 to 64 and offers each product in the cycle the
       previous one is accepted, and ``modexp_sizes`` (an exponent of ones
       at every fourth word count) in ``test-top`` and ``test-top-f``
   * - 25
     - T's 64-bit shift makes each step's four-word window span two 256-bit
       rows, so an accumulator of one-port rows gives at most half a step
       per cycle and misses every MODEXP cycle target by about two times.
     - high
     - T is held in flops as four word-interleaved banks with one read and
       one write per step, shared by a lane's two long contexts.
     - ``make perf-rsa``, outside the test command, which prints the steps
       per cycle of a lone 4,096-bit product
   * - 26
     - The lane took m′ from the context modulus table, which only
       CTX_LOAD fills, so a MODEXP reduced with the m′ of the context its
       ignored context field named.
     - medium
     - BIND has the precompute unit check m and compute m′, and the long
       context keeps m′, N and the bit length of m.
     - ``modexp_values`` in ``test-top`` and ``test-top-f`` (context
       fields naming a VALID and an INVALID context)
   * - 27
     - Four rings of 4,096-bit MODEXPs filled all 16 job slots, twelve of
       them waiting for a store region, and an elliptic-curve ring got no
       slot for about 25 ms.
     - medium
     - Each ring has a long attribute, and the ring unit fetches from a
       long ring only while the slots held by long rings are below the
       long-slot limit (``LONG_LIMIT``, reset value 4).
     - ``modexp_limit`` in ``test-top``, and ``modexp_long_rings`` in
       ``make test-top-long``, outside the test command (sixteen 4,096-bit
       MODEXPs on four long rings while batches of verifies keep
       completing)
   * - 28
     - A 520-byte exponent with leading zeros passed the checks, and build
       F ran its windows over 4,160 bits, reading a stale register above
       the staged exponent.
     - medium
     - The DMA passes on the effective length min(L, 512) bytes, which
       bounds the windows.
     - ``modexp_ct`` in ``test-top-f``, whose 520-byte exponent takes the
       cycles of the same exponent as 512 bytes
