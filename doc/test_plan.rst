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
               new load generation; adjacent destinations; a lone product
               after a drained pool takes lane 0, fetches its modulus once
               and reaches its first step in the same cycles every time
test-alu       every ALU operation and its flags at every word count
test-opm       20 random requesters: nothing lost, duplicated or reordered,
               read-after-write data, bounded waits, scoreboard events; the
               write and read round-robin orders restart after an idle cycle
test-seq       hazards (two readers then a writer, a held operand read),
               flag and digit-stream waits, index modes including a digit
               read behind an older index user, kill and drain, start
               rejects and context races, issue rate, bounded grants
test-scal      wNAF and fixed-window recoding, digest truncation for 20- to
               80-byte digests, r and s range checks; in build F, killed RND
               and SCAL BLIND micro-ops with entropy stopped (running, waiting
               for lambda, and queued behind one that still waits) complete
               once with ABORTED and take no entropy word
test-pre       m', R mod m, bit length and rejections for every width
test-ctx       context states, reference counts, invalidation, CLD and CST
test-dma       loads and stores of every length and alignment, digests,
               descriptor fetch, completion writes, SLVERR and DECERR, the
               burst and response of every failing transfer, and loads and
               stores that cross a 4 KB boundary from every offset up to 96
               bytes before it, where every AR and AW must start at the next
               beat and run to the end of the operand, 16 beats or the page
               end, whichever comes first
test-ring      ring order and exactly-once completion, the CTX_LOAD fence,
               aborts with slow descriptor reads, priority and weights,
               descriptor and completion errors, the error record of every
               completion
test-regs      reset values, access semantics, clamps, interrupts,
               coalescing by count, timeout and both, an acknowledgement
               racing a completion, settings changed while pending, the
               prescaler, the error log (push and pop in one cycle, full
               log, overflow, empty pop, clear), the lost count up to 65,535
               and through 131,079 more losses, a POP and a CLEAR of a
               saturated log, and a loss in the cycle before, of and after a
               CLEAR of the saturated count, placed by the s_axil handshake,
               the key registers of both builds, reset in mid-activity and an
               access in the first cycle after reset
test-ucode     the microcode on an instruction-level model: context loads
               with the G table checked, verifications including forged and
               degenerate cases, raw field and point commands; raw point
               commands on curves of even order over each named prime (a = 0,
               -3 and random, b = -x0^3 - a x0) with the point T = (x0, 0) of
               order two, Q + T, 2T, T + T, k T and k (Q + T) for even and odd
               k, and s P + t Q mixes of them
=============  ================================================================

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

Top-level tests
---------------

``test-top`` runs the class-based testbench on fixed seeds against
``isk_top_v`` with curves up to 256 bits. ``test-top-long`` runs the same
tests on the wider curves. The tests are ``reg_reset``, ``reg_access``,
``reset_first_cycle``, ``ctx_load``, ``verify``, ``ring_order``,
``ctx_inval``, ``ctx_fence``, ``ctx_reload_traffic``, ``abort``,
``abort_desc_read``, ``desc_error``, ``bus_error``, ``ctx_load_killed``,
``field_raw``, ``even_order``, ``reset_traffic`` and ``random``. A result checker bound in the
core recomputes every multiplier and ALU result from the operands at issue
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

``even_order`` loads three curves of even order (a = 0, -3 and random) over
each of secp160r1's, secp224r1's, secp256k1's and P-256's primes, one prime
per part, and runs PADD, PDBL, PMUL and PMUL2 with P = Q = T, with P = kG + T
and Q = T, and with P = T and Q = kG + T, where T has order two. The
reference model computes the results on a group with no order set.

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
of ``PENDING``, ``IRQ``, ``IRQ_EN``, ``COAL``, ``COAL_TICK`` and
``IRQ_STATUS``. An s_axil read returns the state before the edge that takes
its address. ``irq`` and the ``IRQ`` bits may follow a change of their cause
by up to 2 cycles. The timer sets ``CPL`` between ``TIMEOUT`` x
(``COAL_TICK`` + 1) and (``TIMEOUT`` + 1) x (``COAL_TICK`` + 1) cycles after
the completion that started it, widened to the shortest and longest tick
when ``COAL_TICK`` changes while the timer runs. A ``COAL`` write may govern
the cycle it is taken in or the next one. A write that s_axil takes while the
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
=================  ============================================================

The saturation of the lost count at 65,535 is tested in ``test-regs`` alone,
which drives the register file's error input directly, because the top level
would need more than 65,000 failed completions.

Proofs and mutants
------------------

``make formal`` proves ring order, exactly-once completion and slot safety
for two rings and four slots by induction, the bounded grant of the issue
arbiters, and the equivalence of the surviving mutants.

``make formal-mmul`` checks one multiplier lane built with 8-bit words, one
word per chunk and two-word moduli, so R is 2^16. The lane harness issues one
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
word products.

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
==========  ===============  ===============================================

The lane task takes three results as assumptions: the row sum of each step
is the product of that step's recurrence words (array), each quotient word is
the recurrence's (mi), and the dropped low words of the recurrence are zero
(cios_low). The inputs of the first two are the step words and launch values
that the lane task itself checks three and five cycles earlier. Together the
tasks give result = t with (t + c m) R = a b + q m and t < m, which for odd m
is result = a b R^-1 mod m. The bound of 67 steps is reset, the issue, at
most 64 cycles to the final result write, and two more.

In the cios task, a b and q m are written as the sums of their 8 by 8 word
products, each shifted to its place. That such a sum equals the integer
product is the distributive law, and no task proves it. Bitwuzla, yices and
boolector each ran five minutes on it for two 16-bit factors without a
result.

The cios, control and lane tasks use yices, and the others bitwuzla, which
is the faster of the two on mi. With bitwuzla the lane task stayed at step 21,
the second accumulator value, for two minutes before it was stopped.
``make formal-mmul`` gives each task 420 s and took these times, 2 min 12 s
in all, on the shared 8-core machine:

==========  ========
Task        Time (s)
==========  ========
digit              2
array              9
mi                16
cios_low           1
cios               3
cios_bound         1
control           11
cover             29
lane              60
==========  ========

The times grow with the load on the machine. In a ``make formal`` run beside
the other proofs and other users' jobs, the lane task took 257 s.

The multiplier unit test asserts the same product property in simulation,
as result R mod m = a b mod m with result < m, for every result at 64-bit
words and every width from 160 to 521 bits.

Mutants
~~~~~~~

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each
row is a one-line fault that is applied to its own copy of the tree and never
to the product. A row gives the file, the line drawn, its class (control or
data), the operator, the old and the new text, and the catching test.

``dv/mutants/draw.sh`` draws the lines with ``shuf`` from a fixed seed, half
control lines and half data lines, and gives each line the first operator of
its fixed list that applies. ``draw.sh SEED COUNT FILE...`` draws over all the
files together, ``--each`` draws COUNT rows from every file, an argument
``@LIST`` names a file that lists RTL files, and ``--chosen`` appends a fault
picked by hand. Generated files, the constant conditions of generate blocks
and lines that already have a row are never drawn. Rows are only appended. A
row leaves the table only when its copy does not build or its line is gone.

``make mutants`` runs ``dv/mutants/run.sh``. For every row whose catching test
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
``test-ucode-quick``               the microcode model with fewer cases per
                                   curve
``test-key-macros``                the key store test over the RAM wrapper's
                                   ASAP7 branch, with models of the macros
``build/top/runs/<run>.log``       one top-level run of build V, or of build F
                                   under ``runsf``
=================================  ============================================

A top-level row builds the whole-engine simulator in its copy while it holds
a lock, so that only one whole-top compile runs at a time. The run is judged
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

Other work changes ``rtl/isk_seq*.v``, ``rtl/isk_scal*.v``,
``rtl/isk_dma*.v``, ``rtl/isk_mmul_lane.v`` and ``rtl/ucode``. Their rows
(M01, M11, M14, M15, M20, M24, M28, M30 and M80 in the sequencer, M02, M13,
M61, M62, M64 to M69, M71 to M76, M87 and M88 in the scalar unit, M07 to M09,
M47 and M48 in the DMA engine, M03 in the lane, M79 and M81 to M83 in the
microcode) are applied at the matching line nearest the one drawn, so they
follow edits above them, and a row whose text is gone is reported as such.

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
``ecdh_even_order``   ECDH on curves of even order over P-256's prime, whose n
                      is not the order of the peer: the peer T = (0, 0) on
                      y^2 = x^3 + a x and T = (x0, 0) with x0 nonzero on a
                      curve of the kind of ``even_order``, both of order two,
                      with odd keys (x of T) and even keys (INFINITY); a random
                      peer, whose shared x is also compared with the x of
                      (d + lambda n) Q for the lambda it drew; and raw k T for
                      odd k on the variable-time path
====================  =========================================================

An operand cannot encode the point at infinity. The peer keys of
``keyed_operands`` are the nearest encodings (one zero byte is the SEC 1
form of infinity), and T of ``ecdh_even_order`` is the nearest peer whose
multiple is at infinity. The interface specification does not say whether
an empty point operand is malformed or (0, 0), so either status is taken.

Constant time
~~~~~~~~~~~~~

``make ct`` runs one simulation per curve and operation (SIGN, ECDH and
KEYGEN on secp256k1, P-256, P-384, P-521, brainpoolP256r1, brainpoolP384r1
and brainpoolP512r1), ``JOBS`` at a time, from a simulator built with
``+define+ISK_CT_PROBE``. Each runs ``CT_N`` jobs (1,000 by default) one at a
time with a new random key (SIGN, ECDH) and new entropy, with the bus model,
register driver and both streams at full speed, the bus model answering
reads and write responses oldest first, and every buffer at the same
alignment. For every job the probe records each micro-op the sequencer
issues on its MUL, ALU and AUX ports (operation, registers, immediate, port)
with its cycle from the job's first issue. The pick bit of a SEL (imm[8]) is
left out, because the sequencer writes the resolved condition there. All
jobs of one curve and operation must show the same cycles from first to last
issue, the same cycles from descriptor fetch to record write and the same
hash of the micro-op record. On a difference the run prints the first
micro-op where the record departs from the first job's, with its
neighbours.

The first two SIGN or KEYGEN jobs give the number of entropy words a job
takes, and every later job must draw its nonce or key at the offset that
count predicts. Every ``CT_REDRAW`` jobs (50 by default) the driver places
words that reduce to zero mod n at the next job's predicted offset. The
model reports that job as a redraw, and its cycles are printed apart and not
compared. ``ct-short`` runs P-256 with 5 jobs per operation in the CI
(``make test``), the fifth with a forced redraw. Each constant-time job on
a 256-bit curve takes hundreds of thousands of cycles, so the default
``make ct`` runs for days; set ``CT_N`` for a shorter run.

The fourth job repeats the second job's key, operand and entropy words. When
the two agree but differ from other jobs, the difference may still come from
state that the engine carries from one job to the next and that repeats
every second job, so the run names the first differing micro-op rather than
a cause.

``ct`` does not force a blinded scalar that is even before the engine adds
n. About half of its random jobs take that path, and ``blind_even`` forces
it.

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
``keyed_operands``,                    SIGN, ECDH and KEYGEN microcode
``ecdh_even_order``
``rng_pause``                          the entropy queue and the microcode
``rng_abort``                          the kill of ``isk_scal``, the abort of
                                       ``isk_ring`` and ``isk_seq``
``pmul_even``, build V tests on F      ``isk_top_f`` and ``rtl/isk_f.f``
=====================================  =======================================

Cover points
------------

``make coverage`` builds the unit tests and both top-level testbenches with
Verilator's line and user coverage, in ``build/cov`` apart from the normal
simulators, runs every unit test that simulates RTL (all but
``test-ucode``) and the top-level runs of ``test-top`` and ``test-top-f``,
and merges the data. You shorten the top-level lists with
``COV_TOP_V_RUNS`` and ``COV_TOP_F_RUNS``. The report gives line and branch
coverage of each module in ``rtl/`` and the hits of each cover point below,
from the top-level runs and from the unit tests apart. A line counts as
code when it lies in a line or branch point of Verilator, and as hit when
any point on it counted. Each arm of an if, case or conditional operator is
one branch. The target fails when a run fails, a run leaves no data, a
module has no data, line or branch coverage of ``rtl/`` is below 90%, or a
cover point is never hit. ``dv/cov/exclusions.txt`` lists the code that no
test can reach by design, each range with its reason.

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
=============================  ======================================================

P = Q and P = -Q on the variable-time path are taken as branches of the
microcode, which the checkers do not see, so they have no cover point.
