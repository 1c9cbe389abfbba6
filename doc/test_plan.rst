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
               descriptor fetch, completion writes, SLVERR and DECERR
test-ring      ring order and exactly-once completion, the CTX_LOAD fence,
               aborts with slow descriptor reads, priority and weights,
               descriptor and completion errors
test-regs      reset values, access semantics, clamps, interrupts, reset in
               mid-transfer and an access in the first cycle after reset
test-ucode     the microcode on an instruction-level model: context loads
               with the G table checked, verifications including forged and
               degenerate cases, raw field and point commands
=============  ================================================================

Top-level tests
---------------

``test-top`` runs the class-based testbench on fixed seeds against
``isk_top_v`` with curves up to 256 bits. ``test-top-long`` runs the same
tests on the wider curves. The tests are ``reg_reset``, ``reg_access``,
``reset_first_cycle``, ``ctx_load``, ``verify``, ``ring_order``,
``ctx_inval``, ``ctx_fence``, ``ctx_reload_traffic``, ``abort``,
``abort_desc_read``, ``desc_error``, ``bus_error``, ``ctx_load_killed``,
``field_raw``, ``reset_traffic`` and ``random``. A result checker bound in the
core recomputes every multiplier and ALU result from the operands at issue
and checks every digit the scalar unit returns.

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
the cycle it is taken in or the next one. ``ERR`` is set at most 2 cycles
after the record's ``COMP`` advance. Where the outcome depends on a choice
the specification leaves free, the model accepts either value until the next
acknowledgement settles it.

The model places a record's ``COMP`` advance at the edge that takes its write
response on m_axi, since ``PENDING`` counts it in that cycle. For a diagnosis
run you can move it N cycles later with ``+COMP_LATENCY=N`` on the simulator
command line, and no run of ``test-top`` sets it. ``+REGS_TRACE`` prints every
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

The saturation of the lost count at 65,535 is not tested, because it takes
more than 65,000 failed completions.

Proofs and mutants
------------------

``make formal`` proves ring order, exactly-once completion and slot safety
for two rings and four slots by induction, the bounded grant of the issue
arbiters, and the equivalence of the surviving mutants. ``make mutants``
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
