Microarchitecture
=================

This guide describes the units inside the engine and the protocols between
them. What software sees is in the interface specification
(``interface.rst``). All widths, opcodes and field positions named here are
defined once in ``rtl/isk_defs.vh``.

Values and registers
--------------------

A field value is a little-endian sequence of 64-bit words. Every job slot has
32 registers of up to 9 words (576 bits). A micro-op that names a modulus
(``msel``: p or n) works on ``nw`` words, the word count of that modulus in the
job's context, and every register it reads or writes is taken over exactly
``nw`` words. A beat is 256 bits (4 words), so a value of ``nw`` words is
``ceil(nw/4)`` beats. A writer writes all ``ceil(nw/4)`` beats and zeroes the
words from ``nw`` to the end of its last beat. A reader reads the same beats
and ignores any words from ``nw`` up. Words in beats above ``ceil(nw/4)`` are
never read.

Job flow
--------

``isk_ring`` allocates a slot, has ``isk_dma`` fetch the descriptor into the
slot's descriptor buffer and presents jobs to ``isk_seq`` on the start port,
at most one per cycle, each ring's jobs in ring order. ``isk_ring`` also holds
back a CTX_LOAD until every older job of its ring has completed, and holds
back every younger job of the ring until the CTX_LOAD has completed.

``isk_regs`` decodes the commands of ``CTRL``, of an accepted ``SIZE`` write,
of ``CTX_INVAL`` and of ``KEY_CTRL`` from the held write in the cycle in which
the write acts, and ``isk_ring``, ``isk_ctx`` or ``isk_key`` takes the command
at the next edge. Its result therefore shows to an s_axil read accepted two
edges after the edge that took the write. ``isk_ring`` accepts a descriptor at
its fetch grant, and ``FETCH`` and the in-flight count include it from the
next edge. A ring that is stopped or aborted grants nothing from the cycle
after the command, so a descriptor granted in the command's own cycle is the
last one accepted.

``isk_seq`` decodes the opcode and checks it against the build (BAD_OPCODE),
then checks the context: a CTX_LOAD needs the context neither LOADING nor
referenced by any job (otherwise CTX_BUSY); every other opcode needs the
context VALID (otherwise CTX_INVALID). Last, a job other than CTX_LOAD and
MODEXP needs its context's form in the ``forms`` mask of its entry, or the
EdDSA bit of the mask and an EdDSA context (otherwise FORM). A rejected job takes no reference and
changes no context state; it is reported done at once with its status. An
accepted job increments the context's reference count (``ref_inc``); an
accepted CTX_LOAD also sends ``load_begin``, which sets the context LOADING and
increments its load generation, and carries the ``FORM`` flags of the
descriptor. When the job is done ``isk_seq`` sends
``ref_dec`` for a job that took a reference, and for a CTX_LOAD also
``load_end`` with ``ok`` set when the status is OK. ``load_end`` sets the
context VALID when ``ok`` is set and INVALID otherwise.

A job is done when its program has ended or been killed and none of its
micro-ops is in flight in any unit. ``isk_seq`` then reports
``job_done`` (slot, status) to ``isk_ring``, at most one per cycle. A kill
(``kill_valid`` with a slot mask, from a ring abort) stops issue for every
running job in the mask and sets its status to ABORTED. A unit completion with
a nonzero status kills its job with that status, unless the job already has a
nonzero status.

Job fields
~~~~~~~~~~

``isk_ring`` presents the descriptor fields of a job with its start, and each
job context ``isk_seq_job`` keeps them until the job's next start. The job's
form comes from ``isk_seq_start``. A CTX_LOAD takes the ``FORM`` flags of its
descriptor, 3 included, MODEXP takes W, and every other job takes the form
its context shows at the start. A job that starts on a context that is not
VALID is rejected, so it never runs on a stale form.

==============  =====  ==========================================================
Field           Bits   Source and use
==============  =====  ==========================================================
``key``         5      descriptor bits 20:16, imm[4:0] of KLD and KST in build F
``dflags``      8      descriptor flags byte, BRX ``mod_n``, ``y_odd``, ``derive``
``form``        2      ``FORM`` flags or the context's form, BRX ``form_e`` and
                       ``form_m``, imm[5:4] of PRE
``cofactor``    8      descriptor byte 12 (cofactor h), imm[15:8] of PRE
==============  =====  ==========================================================

``isk_seq_job`` writes the form and the cofactor into every PRE micro-op it
issues, over whatever the microcode holds in those bits, so ``isk_pre`` sees
them for FORMCHK, HN and HASSE. The sequencer counts HN as a write of its
destination, as it does MODCHK and LCHK, so a reader of h n waits for it.

Error records
~~~~~~~~~~~~~

``isk_dma`` reports every read beat and every write response that carries
SLVERR or DECERR, with the slot, the response and the start address of the
burst it belongs to. Reads of descriptors and operands arrive on the read
report and result writes on the write report. ``isk_ring`` keeps the first
report of each slot from the slot's allocation on, the read report winning
when both name one slot in the same cycle. A record write's response and
burst address come with its ``cpl_done``.

When a record write's response returns, ``isk_ring`` builds the ``ERR_INFO``
word from the ring, the record's index and status and either the failed
record write or the slot's first failing transfer, and sends it with the
address to ``isk_regs`` in the next cycle on ``evt_err``. ``isk_regs`` queues
it in ``isk_regs_errlog`` and sets the ring's ``ERR`` bit. ``isk_regs_coal``
counts ``evt_cpl`` and ``evt_cpl_error`` toward ``CPL``.

==================  ==========  ================================================
Signal              Direction   Meaning
==================  ==========  ================================================
``rd_err``          dma->ring   valid, slot, response, burst start address
``wr_err``          dma->ring   valid, slot, response, burst start address
``cpl_done``        dma->ring   adds the response and address of the record
                                write
``evt_err``         ring->regs  valid, ``ERR_INFO`` word without ``VALID``,
                                address
==================  ==========  ================================================

Micro-op issue
--------------

``isk_seq`` has three issue ports: MUL (``isk_mmul``), ALU (``isk_alu``) and
AUX. The AUX port has one valid per target unit (``isk_dma``, ``isk_ctx``,
``isk_pre``, ``isk_scal`` and, in build F, ``isk_key``) and one shared
payload. A port transfers when valid and ready are both high; ready does not
depend on valid. Every issued micro-op carries the job's slot, the job's
context, ``nw`` of its modulus, its operation, resolved register numbers
(index modes already applied), ``msel`` and the immediate.

Each issue port has an output register and one skid entry behind it. A job
may be granted a port in any cycle in which the port's skid entry is empty,
so the issue decision and every scoreboard update depend only on registers of
``isk_seq`` and never on a unit's ready in the same cycle. The port presents
its micro-ops in grant order, as follows.

======================================  =====================================
Grant cycle                             Micro-op presented
======================================  =====================================
port empty                              next cycle
unit takes the held micro-op            next cycle
unit holds off                          into the skid entry, presented the
                                        cycle after the unit takes the one
                                        ahead of it
skid entry full                         no grant
======================================  =====================================

A unit that stays ready therefore receives one micro-op per cycle, with the
same latency from grant to presentation as an unbuffered port.

The AUX port serves up to five units with one payload, so a micro-op that
waited there for a busy unit would hold back the others. ``isk_seq`` grants
an AUX micro-op only toward a unit that was ready in the previous cycle,
has no micro-op in the port and was not presented one in the previous
cycle. A unit that turns busy on taking a micro-op is seen busy before the
next one is granted to it. Two micro-ops to the same AUX unit are therefore
presented at least three cycles apart, while micro-ops to different units
can follow each other in consecutive cycles.

Issue loop
~~~~~~~~~~

The sixteen jobs are laid out as hardened blocks around the shared logic of
``isk_seq``, so the issue decision is split over two cycles. No path runs
from one job block through the shared issue logic back into a job block in
one cycle. Every issue-loop signal that enters a job block comes from
registers outside it. The grant passes one OR gate that joins the grant
registers of the three ports.

1. In the offer cycle, each job offers at most one micro-op, the oldest
   eligible entry of its window, on the port of that micro-op. Its choice
   reads only its own registers and its own copies of the port's registers
   listed below.
2. In the same cycle, each port (``isk_seq_issue``) masks the offers with its
   exact state, grants one of the remaining offers and pushes the winner's
   micro-op into its port buffer.
3. In the next cycle, the job sees its grant register. On a grant it marks
   the entry issued and updates its scoreboard.

==================  =======================  =================================
Register            Copies                   Value
==================  =======================  =================================
``granted``         one per job and port     the job won the port in the
                                             previous cycle
``room_hint``       one per job and port     the port advanced or had an
                                             empty skid entry in the previous
                                             cycle
``unit_hint``       one per job and AUX      the unit was ready and had no
                    unit                     micro-op in the port in the
                                             previous cycle
==================  =======================  =================================

The two hints are the exact room and unit-ready registers of the port without
their term for the previous cycle's push, so that the push never fans out to
the sixteen copies. A hint can therefore be set for one cycle after a push
while the exact register is clear. The port counts an offer only when its
exact room register is set and, for AUX, when the exact ready register of the
offer's unit is set. An offer removed by this mask is lost like an offer that
loses the arbitration. Yosys merges equal registers even when the register
carries ``keep``, so ``isk_seq_issue`` also sets ``keep`` on the process that
writes the copies. Their reset is then logic in front of a plain flop.

Every effect of an issue is applied in the cycle of the job's grant register,
also when the job was killed after its offer. These effects are the issued
mark and the retirement of the window entry, the pending write and read
counts, the flag, stream and scalar bits, the count of micro-ops in flight,
and the secret and SCRUB marks. Until then the offered entry stays in the
window's pairwise hazard check, so a younger entry offered in the grant cycle
has no hazard with it whether or not it was granted. In the grant cycle the
granted entry is held back from the offer, and its reads count toward the
limit of three pending reads per register. An entry that lost may be offered
again in the cycle after its offer. A job reports done, offers its SCRUB and
runs a SYNC only when no offer of it is outstanding.

The scoreboard now takes an issue in the cycle after the port buffer took the
micro-op, which is the earliest cycle in which a unit can take it. Every unit
registers a micro-op on taking it, so its first operand memory event and its
completion come later. ``isk_seq_chk`` asserts that every operand memory event
finds its pending bit set and every completion finds a micro-op of its job in
flight.

The loop costs one cycle in two places. An issued entry stays in the window
one cycle longer, and a control micro-op at the head runs one cycle later
after the last micro-op ahead of it is granted.

=================================  ======  ======  ==============  ========================
Measurement                        Before  After   Target          Measured by
=================================  ======  ======  ==============  ========================
secp256k1 verify, cycles each      9,042   9,050   at most 11,250  ``make perf``
P-256 verify, cycles each          9,485   9,504   at most 11,250  ``make perf``
Multiplier lanes busy at 192 bits  66.3%   66.1%   at least 65%    ``make perf-widths``
=================================  ======  ======  ==============  ========================

The figures before were measured with the issue decision and its scoreboard
update in one cycle. At the other widths, from 224 to 521 bits, ``make
perf-widths`` finds the lanes between 74.7% and 91.2% busy.

Grant order
~~~~~~~~~~~

Each port grants the requesting job that it granted least recently. A job
that loses a cycle is passed only by a job that was ahead of it, which then
falls behind it, so every job is granted within 16 cycles in which its offer
reaches the arbiter, however its offers come and go with its operands and its
unit. The checker ``isk_seq_chk`` counts these cycles for every job and port
in every test that contains ``isk_seq``.

Let 16 jobs each hold a ready MUL micro-op (or ALU micro-op) as the oldest
eligible entry of their windows. A job then offers it in every cycle until it
is granted, and a cycle in which the port grants another job is a cycle in
which this job's offer reached the arbiter and lost. A job is therefore issued
before its port issues 16 micro-ops of other jobs.

``make formal-seq`` checks the ports with the job offers replaced by free
inputs. It states for each port that micro-ops are presented in grant order,
that at most two are held and that every job is granted within 16 cycles in
which its offer reaches the arbiter. For the ALU and for a short product on
the MUL port it also states that a job is granted within 64 cycles of its
first request, provided that the unit takes every presented micro-op within
two cycles and that the job's offer reaches the arbiter in every cycle in
which the port has room. On the MUL port it states that a long micro-op is
presented, held in the skid entry or allowed only toward a long context whose
``long_ready`` is set, assuming that ``long_ready`` falls only when its long
context takes a micro-op and is never low for more than two cycles. The ALU
and AUX proofs pass by k-induction at depth 2, and the MUL proof has not
decided within its time limit on the MODEXP RTL (``doc/signoff.rst``). The MUL
cover task reaches its three cover points, among them a long micro-op waiting
in the skid entry behind a short product that the lanes do not take, but the AUX cover task does not reach two held micro-ops within
its 40 steps. The proof assumes that an AUX unit's ready falls only after the
unit takes a micro-op, and under that assumption no AUX micro-op is ever held.
The sequencer with the one-cycle loop misses the same cover point. The target
therefore fails and stays out of ``make formal``.

Operand memory protocol
-----------------------

``isk_opm`` has one requester port per unit and direction. A request carries
slot, register, beat, write data (write ports only) and ``final``. The request
is held until ``ready``; ready may depend on valid. Read data returns on the
port's response bus exactly ``ISK_OPM_RD_LAT`` cycles after the grant cycle,
with ``rsp_valid``. Register r of slot s lives in bank (r + s) mod 4, so that
the registers every program uses most are spread over the banks across the
jobs. Each bank reports every granted request with ``final`` set on its event
port in the grant cycle (valid, write, slot, register).

A bank grants one access per cycle, to the ALU's two read ports first, then to
the writes and then to the other reads, in round-robin order within each
group. The ALU holds its queue until both sources of its oldest micro-op are
read, so a refused ALU read stalls every ALU micro-op behind it. Two rules keep
the others moving. In the cycle after a read took a bank from a waiting write,
the writes go first. In the cycle after an ALU read took a bank from another
waiting read, all reads share one round-robin order.

Both round-robin orders of every bank restart at the lowest port in any cycle
in which no port requests, so a job that runs alone meets the same order
whatever ran before it.

A writer sets ``final`` on the last beat of a micro-op's destination write. A
reader sets ``final`` on the last beat of each source it reads for a micro-op.
When both sources of a micro-op name the same register, the unit reads it
once and sets ``final`` once.

Scoreboard
----------

Per job, ``isk_seq`` keeps a pending-write bit per register, a pending-read
count per register (two bits), a pending bit for the flags, a pending bit per
digit stream and a written mask. The scoreboard ``isk_seq_score`` in each job
context ``isk_seq_job`` holds the pending bits and counts, the job's in-flight
counts and its secret bit. At issue it sets the pending-write bit of the
destination, adds one to the pending-read count of every distinct source, sets
the flag pending bit for a flag writer and the stream pending bit for a
recoding. A write event clears the pending-write bit; a read event subtracts
one from the count; a ``done`` with a flag mask clears the flag pending bit; a
``done`` of a recoding clears the stream pending bit.

A micro-op may issue when none of its sources has a pending write, its
destination has no pending write and a pending-read count of zero, none of its
sources has a full pending-read count, it writes flags only while the flag
pending bit is clear, and its issue port has room (for AUX, toward a unit
that the port can serve, as described under micro-op issue). A control micro-op that reads
flags waits for the flag pending bit; NEXTD waits for its stream's pending
bit. The issue window is the next four micro-ops in program order and never
reaches past a control micro-op. A micro-op in the window may issue ahead of
an older one only when neither reads or writes a register that the other
writes and neither writes a register the other reads. The digit indices,
the flags and the context store are ordered the same way: a micro-op with an
index mode never passes an older SCAL micro-op, a NEXTD never passes an older
micro-op with an index mode (it would replace the index that micro-op still
has to read), two flag writers never pass each other, nothing passes an
older PRE, and a CST and a CLD never pass each other. Only one SCAL micro-op
of a job is in flight at a time.

Multiplier lanes
----------------

``isk_mmul`` gives each MMUL to one of four lanes, a lane with an idle phase
first. A lane interleaves six products in six phases and gives each phase one
step every six cycles, so a product of ``nw`` words occupies its phase for
``2 nw ceil(nw/4)`` turns. Each phase holds a running product and one waiting
product, each with its own operand buffers.

The lane's phase control (``isk_mmul_phase``) holds the state of the six
phases, the cached modulus tags and the load queue. It accepts products,
issues their operand reads and modulus fetches, and decides and registers the
step of the phase in turn. The lane itself (``isk_mmul_lane``) keeps the
operand and modulus buffers, selects the step's operands and passes the step
through the array (``isk_mmul_array``), the quotient path (``isk_mmul_mi``)
and the output stage (``isk_mmul_out``). It also shares the operand memory
ports with long mode.

A lane binds a new product to a phase when it accepts it, and reads the sources
of its waiting products one beat per cycle in accept order. It takes the first
free phase, idle ones first, counting from the phase whose turn comes as the
last operand beat lands when every read is granted at once (two cycles per beat
of each load queued ahead and of the new product). A waiting product starts in
the turn in which its last operand beat or its modulus arrives, because the
first step reads them a cycle later. A finished product is resolved in one
stage and offered to the operand memory from that stage when the lane's result
buffer is empty.

With every request granted at once, the latencies are as follows; the first
step is the cycle in which the step enters the array (``lane_busy``).

======================================  ==========  ==========  ======
Interval                                nw 3 to 4   nw 5 to 8   nw 9
======================================  ==========  ==========  ======
MMUL accepted to first step             6           8           10
Last step to final result write grant   6           7           8
======================================  ==========  ==========  ======

``make test-mmul`` prints both and fails when the second exceeds
``6 + ceil(nw/4)``.

A lane aims a new product at a phase counted from its phase counter, the
phase whose turn it is. The counter returns to phase 0 in every cycle in
which the lane holds no running or waiting product and takes none, and an
empty lane drops its cached moduli. ``isk_mmul`` restarts its lane pointer and
its modulus port pointer at lane 0 whenever no product is in flight. A job
that runs alone therefore meets the same lane, phase and cache state whatever
ran before it. None of these restarts delays a product, because each
happens only while its unit has nothing to arbitrate.

DMA
---

``isk_dma`` reads through up to four load contexts and four descriptor
fetches, and it starts stores and completion records one at a time. A new load
takes the lowest free context, and its AXI ID is the context number, so a
load into an idle engine always takes context 0. The read address channel
serves the contexts and the descriptor fetches in one round-robin order, the
register write-back serves finished contexts in another, and the write
engine alternates between stores and completion records when both wait.
Each of these restarts in any cycle in which nothing waits for it: the read
order at context 0 in a cycle without a read request, the write-back order in
a cycle without a finished context, and the write engine with stores first
while neither a store nor a record waits. So the reads and writes of a job
that runs alone are ordered the same way whatever ran before it.

``isk_dma_decode`` takes the micro-ops, reads the descriptor and sizes each
transfer over five pipeline stages, and it holds the load and store credits.
``isk_dma_rd`` runs the read channels and the load contexts, with
``isk_dma_fetch`` for the descriptor fetches and ``isk_dma_writeback`` for the
register write-back of finished contexts. ``isk_dma_wr`` runs the element
stores and completion records, and ``isk_dma_lrd`` and ``isk_dma_lwr`` the
long loads and stores.

Each limit on outstanding bursts is kept by one count for the whole master.
``isk_dma_rd`` issues every AR, for load contexts, descriptor fetches and long
loads alike, and counts a read from the cycle it is issued until its last R
beat, so at most 8 are outstanding. ``isk_dma_wr`` counts every write of the
master from the cycle an engine decides to issue it until its B is taken: its
own stores, whose two bursts across a 4 KB page are counted together when the
store starts, its completion records, and each burst of the long store engine.
Neither engine issues an AW that would take the count past 4, so a store or a
record also waits for responses to long bursts, and a long burst for responses
to element stores and records, only while 4 writes are outstanding.

Every AXI output of ``isk_dma`` comes from registers, and no AXI input
reaches one within the cycle. ``m_axi_bready`` is high while the element store
engine has no store completion waiting to be reported, whatever the ID of the
response, so a response to a long burst can wait a cycle or two behind such a
report. Every valid and ready of the master is low while ``rst_n`` is low.

Byte order and exact lengths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A LOAD with imm[8] ``LE`` reads its string little-endian, byte 0 least
significant, for the element, raw and signature kinds, at any length and
byte address, whole or as either half. The rules of the kinds stay the same.
A nonzero byte at or above the width (``nw`` words, or 9 words for raw) gives
RANGE, or SIG_INVALID for a signature half, and for a little-endian string
those bytes are the last ones. The first half of the string (part 1) and the
second half (part 2) are each an integer of their own. A bus error gives
BUS_ERROR as for a big-endian load.

A load context reverses each beat of a big-endian string and shifts it by the
beat's top byte. For a little-endian string it keeps the lanes in order and
shifts the beat by a position that starts at ``15 - a mod 16`` and grows by
16 per beat, so both orders share the context's shifter and accumulator. The
range check takes the lanes above a per-beat bound instead of those at or
below it.

A little-endian digest (kind 1) is decoded as a raw load of the first
``min(L', 72)`` bytes of its part, L' being the part's length. It writes all
nine words, checks no range and sends no digest length to ``isk_scal``, so a
64-byte digest lands whole in one register as a 512-bit integer.

With imm[9] ``EXACT`` a LOAD completes with RANGE, without reading, unless
the operand's length L is exactly ``ceil(bitlen(m)/8)`` for the micro-op's
modulus m, or twice that for a half part or a digest. This check comes
first, so it also decides an odd length with a half part. imm[7] ``ELEN``
cannot express such a length, because it only passes a long load's effective
length to ``isk_scal``. On an Ed25519 context (p of 255 bits) ``load.p`` with
``EXACT`` requires 32 bytes for A, 64 for R and S as halves of one operand
and 64 for the digest, and XDH's peer u needs ``ceil(bitlen(p)/8)`` bytes.

A STORE with imm[8] ``LE`` writes the same ``ceil(bitlen(m)/8)`` bytes and
strobes as a big-endian one, with byte k of the value at offset k. The write
engine shifts the value by ``15 - a mod 16 + 16 w`` bytes for beat w and keeps
the lanes in order instead of reversing them. The long load and store
engines ignore imm[8] and imm[9].

Micro-op word
-------------

==========  =======  ==========================================================
Field       Bits     Meaning
==========  =======  ==========================================================
op          47:42    operation
dst         41:37    destination register
srca        36:32    first source register
srcb        31:27    second source register
msel        26       modulus: 0 p, 1 n
xmode       25:24    index mode: 0 none, 1 add stream 0 index, 2 add stream 1
                     index (to srca; to the field number times two for CLD)
imm         23:0     immediate, by operation
==========  =======  ==========================================================

Control micro-ops
~~~~~~~~~~~~~~~~~

Control micro-ops run inside ``isk_seq`` and occupy no issue port.

=====  ==================================================================
Op     Effect
=====  ==================================================================
NOP    nothing
END    ends the program; the status stays as set (OK by default)
JMP    jump to imm[11:0]
BR     jump to imm[11:0] when flag imm[14:12] is set (clear when imm[15])
BRX    jump to imm[11:0] when condition imm[19:16] holds (fails when
       imm[15]): a-class 0, a-class -3, a-class generic, full build,
       descriptor flag MOD_N, descriptor flag Y_ODD, job form E, job form
       M, descriptor flag DERIVE
CALL   push the next address and jump to imm[11:0] (four-entry stack)
RET    pop and jump
LDCNT  set loop counter imm[12] to: imm[11:0] (source 0), ``nw`` of msel
       (source 1) or the bit length of msel (source 2), source in imm[15:13]
LOOP   decrement counter imm[12]; jump to imm[11:0] when the result is not
       zero
FAIL   set the status to imm[3:0] and end the program
SETF   flags = (flags & ~imm[7:0]) | (imm[15:8] & imm[7:0])
SYNC   wait until none of the job's micro-ops is in flight
=====  ==================================================================

ALU micro-ops
~~~~~~~~~~~~~

All ALU operations work over ``nw`` words of the modulus ``m`` selected by
``msel``. Modular operations take fully reduced inputs and give fully reduced
results.

=====  =============================  ===============================
Op     Result                         Flags
=====  =============================  ===============================
MADD   dst = (a + b) mod m
MSUB   dst = (a - b) mod m
MHALF  dst = a / 2 mod m
CMP    none                           EQ a = b, LT a < b, ZERO a = 0
MSML   dst = k a mod m, k = 2, 3, 4
       or 8 for imm[1:0] = 0..3
ADD    dst = a + b (plain)            CARRY out of word nw-1
SUB    dst = a - b (plain)            LT borrow, ZERO result zero
SHR    dst = a >> 1 (plain)
COPY   dst = a
SEL    dst = imm[8] ? a : b
MNEG   dst = (m - a) mod m
SETI   dst = imm (zero-extended)
CMPM   none                           EQ a = m, LT a < m, ZERO a = 0
=====  =============================  ===============================

The flags an ALU micro-op writes are exactly those in its row; the others keep
their values.

Multiplier micro-op
~~~~~~~~~~~~~~~~~~~

MMUL computes dst = a b R^-1 mod m with R = 2^(64 nw), for fully reduced a and
b, and writes a fully reduced result.

AUX micro-ops
~~~~~~~~~~~~~

======  ======  ===============================================================
Op      Unit    Effect
======  ======  ===============================================================
LOAD    dma     dst = descriptor operand imm[1:0], part imm[3:2] (0 whole,
                1 first half, 2 second half of the operand's bytes), kind
                imm[5:4]: 0 element of nw words (a nonzero byte above nw words
                is RANGE), 1 digest (the leftmost min(L, ceil(bitlen(n)/8))
                bytes; L goes to isk_scal), 2 raw (up to 9 words), 3
                signature component (as 0, but a nonzero byte above nw words
                is SIG_INVALID). An odd
                length with a half part is RANGE. A bus error is BUS_ERROR.
                imm[8] ``LE`` reads the string little-endian, imm[9]
                ``EXACT`` checks its length (see `DMA`_)
STORE   dma     writes srca as a big-endian string of ceil(bitlen(m)/8) bytes
                at the result address plus imm[3:0] times that length, or a
                little-endian one with imm[8] ``LE``
CLD     ctx     dst = context field imm[5:0] of the job's context
CST     ctx     context field imm[5:0] of the job's context = srca
PRE     pre     imm[3:0] = 0 MODCHK: srca holds a modulus for msel; checks it
                (odd, 160 to 521 bits for p, 160 bits to bitlen(p) + 1 for n),
                writes the modulus table entry (m, m', nw, bit length) and
                dst = R mod m; failure is CTX_PARAM. 1 ACLASS: srca holds a;
                classifies it against p (0, p - 3, other) and writes the
                context's a-class. 3 FORMCHK: CTX_PARAM unless imm[5:4] (the
                descriptor's ``FORM``) is 0, 1 or 2, p = 1 mod 4 when it is 1,
                and imm[15:8] (h) is nonzero when it is 1 or 2. 4 HN: dst = h n
                over nine words. 5 HASSE: srca holds h n; CTX_PARAM unless
                (p + 1 - h n)^2 <= 4 p and n^2 > 16 p
SCAL    scal    imm[3:0] = 0 DIGEST: dst = (srca >> shift) reduced once mod n.
                1 RANGE: srca must be 1..n-1, else SIG_INVALID. 2 WNAF: recode
                srca into stream imm[4] with width imm[7:5]. 3 FIXED: recode
                srca into unsigned windows of imm[7:5] bits over bitlen(m).
                4 NEXTD: next digit of stream imm[4], most significant first
======  ======  ===============================================================

NEXTD completes with flags DZERO (digit zero), DSIGN (digit negative) and DEND
(no digit left) and with the stream's index: ``(abs(d) - 1) / 2`` for a wNAF stream
and d for a fixed-window stream. The index is what BR, MMUL and CLD use in
index modes 1 and 2.

A wNAF stream of a scalar below n holds exactly bitlen(n) + 1 digits, so two
streams recoded from scalars mod n stay aligned digit by digit. A fixed-window
stream holds ceil(bitlen(m) / w) digits.

Context store
-------------

``isk_ctx`` keeps, per context, the state (INVALID, LOADING, VALID), a
reference count, a load generation, the a-class, the modulus table entries
for p and n (m, m', nw, bit length) in flops with four registered read ports,
the form, an EdDSA mark, and the constant store. The constant store has 64 fields of 576 bits per
context: the named fields of ``ISK_CF_*`` and, from field 32, the G table as
(x, y) pairs, x of entry k at 32 + 2k and y at 33 + 2k. Field 14 holds the
group-order record. CTX_LOAD's microcode computes it with ALU micro-ops and
writes it by CST, zero when the group order is certainly n and all ones over
p's words otherwise, so the unit stores it like any other constant and needs
no logic of its own for it.

``load_begin`` records the ``FORM`` flags of the load, and a ``load_end``
with ``ok`` makes them the context's form. A MODCHK write of p records
whether p has 255 bits and p = 5 mod 8, and the EdDSA mark is that record
of a load of form E that ends OK. ``ctx_form`` and ``ctx_eddsa`` read W and
zero while the context is not VALID, so a job never sees the form of a load
in progress or of a failed one.

The multiplier lanes keep the modulus per phase under a tag of context,
modulus select and load generation, so a reloaded context is never served
from a stale copy. A lane drops a cached modulus in the first cycle in which
the generation of its context differs from the tag. A generation lasts for a
whole CTX_LOAD, so the 4-bit count can wrap without a stale hit. A lane in which no phase holds a running or a waiting
product drops every cached modulus, and a product that such a lane accepts
fetches its modulus, so the first products of a job that runs alone meet
the same cache whatever ran before it.

Build F
-------

Build F instantiates ``isk_key`` and gives ``isk_scal`` its entropy queue.
Both sit in ``isk_core`` under ``FULL_BUILD``, so build V carries none of
their logic. The core's ``s_key`` and ``s_rng`` inputs are tied off in
``isk_top_v``.

Key unit
~~~~~~~~

``isk_key`` owns the 32 key slots (a RAM behind ``isk_ram_sp``), the valid
bits, the ``s_key`` message buffer and the zeroize walker. It takes AUX
micro-ops on ``ISK_AUX_KEY``, writes job registers through operand-memory
port ``ISK_OPM_P_KEY_W``, reads them through ``ISK_OPM_P_KEY_R`` and reports
on done port ``ISK_DONE_KEY``. It serves one operation at a time in this
order of priority: the walker, an ``s_key`` commit, then a micro-op.

=====  =========================================================================
Op     Effect
=====  =========================================================================
KLD    dst = key of slot imm[4:0] over ``nw`` words of n (msel n). KEY_EMPTY
       when the slot is not valid, KEY_INVALID when the key has a nonzero word
       at or above ``nw``.
KST    key slot imm[4:0] = srca over ``nw`` words of n, and its valid bit
       set. It waits while the walker runs. KEY_EMPTY when a zeroize command
       arrived after it started, and then the valid bit stays clear.
SCRUB  writes zero to all three beats of the 32 registers of the slot
=====  =========================================================================

The key RAM holds three 256-bit beats per slot at row ``{slot, beat}``, 128
rows in all, of which rows with beat 3 are never used. The wrapper maps this
shape onto two ``fakeram7_64x256`` macros, slots 0 to 15 in the first and 16
to 31 in the second. Words 0 to 3 of a key sit in beat 0, words 4 to 7 in
beat 1 and word 8 in the low 64 bits of beat 2. Every write covers all three
beats, so the words above a key are always zero. The valid bits are flops.

The unit finishes the operation it serves before it starts another, and
picks the next one when it is idle. The walker and a commit that wait hold
the micro-op port not ready, so a micro-op is taken only when neither waits.
The operations take these times when the operand memory grants at once.

==========  ====================================================================
Operation   Cycles in the unit
==========  ====================================================================
walker      96, one row per cycle over 32 slots of 3 beats
commit      3, one beat per cycle
KLD         5 to read the three beats and check the key, then one per written
            beat (``ceil(nw/4)``)
KST         one per read beat plus the read latency, then 3 to write the beats
SCRUB       96, one beat per cycle over 32 registers of 3 beats
==========  ====================================================================

The unit reports ``done`` in the cycle after the operation ends. After
reset the walker starts in the first cycle and ends after 96 cycles, so
``s_key_ready`` rises in the 97th cycle. A ``ZEROIZE`` that arrives while an
operation runs starts the walker when that operation ends, at most 97 cycles
later for a SCRUB granted at once.

A KLD samples the slot's valid bit when the unit takes it and checks the key
in its fifth cycle. It completes with KEY_EMPTY when the bit was clear or a
zeroize arrived before the check, and with KEY_INVALID when a word at or
above ``nw`` is nonzero. A zeroize that arrives after the check lets the KLD
finish with the old key, because the job read the slot before the command. In both cases it still
writes all ``ceil(nw/4)`` beats of its destination, with zeros, so the
scoreboard sees the write and no key bit reaches the register. A KST reads
its source, drops the words from ``nw`` up, writes all three beats and sets
the valid bit. When a zeroize arrives during a KST, the KST finishes its
reads, writes nothing to the key RAM and completes with KEY_EMPTY.

The message receiver keeps a nine-word buffer apart from the key buffer of
the micro-ops, so ``s_key`` words keep arriving while a micro-op runs. After
the last word of a well-formed message the receiver holds ``s_key_ready`` low
until the commit has written the slot. Both buffers are cleared when their
message or operation ends, when a message is dropped and on reset, so no key
bit stays in a flop after its use.

A ``zeroize`` pulse clears the valid bits and sets the walker pending at the
next edge. The pending walker holds ``s_key_ready`` low, so a header offered
in any later cycle waits until the walker has ended, and its message is then
kept. A message with a word taken in the pulse's cycle or earlier is erased
or discarded. Its buffered words are cleared, a running commit stops without
setting the valid bit, and a waiting commit does not start in the pulse's
cycle, because the walker is not pending there yet. The rest of a discarded
message is consumed up to ``s_key_last`` after the walker, and no
``KEY_STATUS`` record is made.

``isk_seq`` places the job's key slot from the descriptor in imm[4:0] of KLD
and KST, so microcode never names a slot. SCRUB is not in microcode.
``isk_seq`` sets a per-job secret bit when it issues KLD, KST, RND or SCAL
BLIND. When a job with the bit set has ended or been killed and none of its
micro-ops is in flight, ``isk_seq`` issues one SCRUB for it and reports the
job done only after the SCRUB's ``done``.

``isk_regs`` and ``isk_key`` exchange these signals.

==================  =========  =================================================
Signal              Direction  Meaning
==================  =========  =================================================
``zeroize``         to key     high in the cycle a ``ZEROIZE`` write acts
``key_err_clear``   to key     high in the cycle a ``CLEAR`` write acts
``key_valid``       to regs    32 valid bits
``key_busy``        to regs    walker running
``key_msg_err``     to regs    sticky dropped-message flag
``key_err_reason``  to regs    3 bits, reason of the last dropped message
``key_err_count``   to regs    8 bits, dropped messages, saturating
``key_err_slot``    to regs    8 bits, SLOT field of the last dropped message
==================  =========  =================================================

Entropy and blinding
~~~~~~~~~~~~~~~~~~~~

``isk_scal`` holds a four-word queue of flops in front of ``s_rng``. It takes
a word whenever it has room. ``s_rng_ready`` is low while ``rst_n`` is low, so
reset empties the queue and no word is taken during reset. Two more
operations use the queue, and both take a number of cycles that depends only
on the curve, apart from the wait for entropy words and the redraw of a zero.

==========  ====================================================================
Op          Effect
==========  ====================================================================
RND         dst = a value uniform in 1 to m - 1 (msel): bitlen(m) + 64 bits
            of entropy reduced mod m; a zero result draws again
SCAL BLIND  reads srca (a scalar below n, msel n), draws a 64-bit lambda,
            forms k' = srca + lambda n, adds n once more when k' is even (by
            a select, not a branch), and recodes k' into stream imm[4] as
            regular signed windows of imm[7:5] bits
==========  ====================================================================

RND and BLIND take entropy words as the interface specification orders them.
BLIND recodes from the least significant end: each of the D - 1 low digits
is (k' mod 2^(w+1)) - 2^w, after which k' becomes (k' - digit) / 2^w, and the
top digit is what is left.

RND and SCAL BLIND go to an entropy engine (``isk_scal_ent``) with its own
operation queue. DIGEST, RANGE, WNAF and FIXED still go to the operand queue
and NEXTD to the digit reader. An operation that waits for entropy therefore
holds up only the entropy engine, and other jobs' recodings and NEXTD go on.
The engine serves one operation at a time in issue order, so each takes
whole words in arrival order. Its queue has 16 entries, one per job slot,
and the unit's issue port stalls only if it fills. That cannot happen while
``isk_seq`` keeps at most one RND or SCAL BLIND of each job in flight.

RND takes nw + 1 words, nw being the word count of m. Word i gives bits 64i
to 64i + 63 of a value X, and the bits of X from bitlen(m) + 64 up are
dropped. The result is X mod m. The engine starts from the top bitlen(m) - 1
bits of X, which are below m, and shifts in the other 65 bits one at a time,
most significant first. Each step subtracts m from the shifted value one
word per cycle with the borrow in a flop, and a select then keeps the
difference or the shifted value, so every step takes nw + 1 cycles. A zero
result draws nw + 1 new words and starts again, and this is the only step
that depends on the data. SCAL BLIND takes one word as lambda.

The blinded scalar k' is odd and below 2^(bitlen(n) + 65). The multiply
takes one word of n per cycle through a six-stage 64 x 64 multiplier
(registered operands, sixteen 16 x 16 products, four rows, a carry-save
compression, and the low and high halves in turn). An accumulate stage adds the low product word, the
high word of the previous product, the word of srca and, by a select, the
word of n, through two carry-save rows and one carry-propagate add.

A regular stream of width w holds D = ceil((bitlen(n) + 65) / w) + 1 digits,
every one odd and between -(2^w - 1) and 2^w - 1, and the most significant one
positive. With t(i) the w bits of k' from bit wi + 1 up, digit i is
2 t(i) + 1 - 2^w for i below D - 1, and the top digit is the rest of k'
above bit w (D - 1), which is always 1. Each digit comes from the bits of k'
alone, so the recoding takes one cycle per digit, plus one cycle for each
64-bit word written to the digit store. A digit takes w bits in the stream, a
sign bit and the index, so D w is at most 595 bits for n of up to 522 bits
and w up to 5, within the 640 bits the store keeps per stream. Widths 1 to 5
are accepted, since the index has 4 bits. Any other width completes with
BAD_OPCODE and draws no entropy.

NEXTD on a regular stream gives the index (abs(d) - 1) / 2, DSIGN for a
negative digit, DZERO clear, and DEND after the last digit, so the digit
count and the flags that control branches depend on the curve alone. It
takes as many cycles as on a fixed-window stream.

The entropy engine shares the unit's operand memory read and write ports
with the operand engine request by request. A request left waiting keeps the
port, the two engines take turns when both wait, and each read response goes
to the engine whose request was granted ``ISK_OPM_RD_LAT`` cycles before.
The turn returns to the entropy engine in any cycle in which neither engine
requests the port.
The engine uses the modulus table port only while the operand engine is not
reading its modulus, and writes blinded streams into the digit store behind
NEXTD reads and ahead of the recoder.

A job's RND or SCAL BLIND is killed whenever the job fails. ``isk_scal``
watches the ring abort's kill (``kill_valid`` with its slot mask) and the
unit completion bus that ``isk_seq`` reads, and kills a slot in the cycle in
which its ring aborts or any unit completes one of its micro-ops with a
status other than OK. This is the rule by which ``isk_seq`` kills the job.
Only the entropy engine acts on a kill, since every other operation of the
unit ends without entropy. A killed RND or SCAL BLIND that
waits for an entropy word stops waiting, takes no further word and
completes with ABORTED. One that is past its draw runs to its end. A killed
operation still in the queue completes with ABORTED without starting, when
it reaches the head or, while the engine serves another operation that may
itself wait for entropy, out of order. An operation answered out of order
leaves its entry in the queue, and the entry is dropped when it reaches the
head. So every killed job gets its one completion and its slot frees even
when ``s_rng`` delivers nothing. The ABORTED completion comes at least a cycle
after the failing completion, and ``isk_seq`` keeps a job's first failing
status, so a job failed by an operand read ends with BUS_ERROR, not ABORTED.
A FAIL or END micro-op ends a job without a kill, but no program reaches one
while an RND or SCAL BLIND of the job is in flight. Only SIGN, ECDH and KEYGEN
issue them, and each FAIL or END that follows one in these programs comes
after a SYNC or after a branch whose flags are computed from its result.

These are the cycles from issue to completion, with operand memory always
ready and an entropy source that never pauses, as ``make test-scal`` measures
and prints them. They include the draw of the entropy words and no redraw.
The test finds the same count for every scalar, lambda and entropy value of
a curve.

======  =====  ================  ================
Bits    RND    SCAL BLIND w 3    SCAL BLIND w 5
======  =====  ================  ================
160     272    107               77
256     338    142               100
521     670    242               164
======  =====  ================  ================

Selects
~~~~~~~

SEL takes its condition from imm[10:9]. ``isk_seq`` resolves it into imm[8]
before issue, so the ALU sees a plain SEL and spends the same cycles on
either value. Only build F resolves sources 1 and 2. Build V issues such a
SEL with imm[8] as the microcode wrote it, because its one conditional
select, in CTX_LOAD, forms the group-order record (field ``ORDER``), which
only build F's programs read.

======  =======================================================================
Source  Condition (true picks srca)
======  =======================================================================
0       imm[8]
1       the index of stream imm[11] equals imm[15:12]; waits for the stream's
        pending bit as NEXTD does
2       flag imm[14:12] is set; waits for the flag pending bit as BR does
======  =======================================================================

The constant-time routines read every entry of a table and keep the wanted
one with source 1, and apply a digit's sign with an MNEG and a source-2
select on DSIGN. No register number, constant-store field or branch depends
on a secret.

SHA-512 unit
~~~~~~~~~~~~

``isk_sha`` computes SHA-512 (FIPS 180-4) for the HASH micro-op of build F.
A HASH hashes a list of fields taken from the job's registers, followed by an
optional message stream that ``isk_dma`` reads from a descriptor operand, and
writes the 64-byte digest to ``dst`` as a little-endian integer: digest byte
0 is bits 7:0 of word 0, words 0 to 7 hold the digest and word 8 is zero.
When the micro-op asks for it, the unit also computes a keyed polynomial hash
of the stream over GF(2^128), which ED_SIGN uses to check that both reads of
M returned the same bytes. The HASH fields are given in the microcode guide.
``isk_core`` does not instantiate the unit yet, so it has no AUX target,
operand memory port or done port number of its own.

==================  =========  ==================================================
Port                Direction  Meaning
==================  =========  ==================================================
``s_uop_*``         in         AUX micro-op (valid, ready, slot, ctx, nw, op,
                               dst, srca, imm), as ``isk_ctx`` takes it
``kill_valid``,     in         ring abort with its slot mask
``kill_mask``
``s_done_*``        in         the unit completions that ``isk_seq`` reads
``m_msg_*``         out        stream request (valid, ready, slot, operand)
``s_msg_*``         in         stream words (valid, ready, data, bytes, last,
                               error)
``m_rd_*``          out        operand memory reads, 256-bit beats, data
                               ``ISK_OPM_RD_LAT`` cycles after the grant
``m_wr_*``          out        operand memory writes
``m_done_*``        out        completion (valid, slot, status)
==================  =========  ==================================================

You should read a HASH's message as the field bytes followed by the stream
bytes. A field of L bytes is bytes 0 to L - 1 of its register, byte j being
bits 8 j + 7 to 8 j. The three field lengths (32, 64 and 72 bytes) are whole
words, so the unit moves the message as 64-bit words and only the last word
of the stream can be partial. ED_SIGN's h = SHA-512(seed) is one 32-byte
field, r = SHA-512(prefix || M) a 32-byte field and the stream, k =
SHA-512(R || A || M) two 32-byte fields and the stream, and CTX_LOAD's curve
tag seven 72-byte fields without a stream.

The HASH reads these registers and writes these, which the sequencer's
scoreboard must track.

=========================  ====================================================
Register                   Use
=========================  ====================================================
srca to srca + FIELDS - 1  fields, modulo 32, read once each
KEY                        polynomial key in bits 127:0, read when POLY is set
dst                        digest, three beats written
PDST                       polynomial hash in bits 127:0, the rest zero, three
                           beats written when POLY is set
=========================  ====================================================

KEY must not name a field register, and dst and PDST must differ from both.
The unit sets ``m_rd_final`` on the last beat of each field and on the key
beat, and ``m_wr_final`` on beat 2 of each destination.

Message stream
^^^^^^^^^^^^^^

When it starts a HASH with STREAM set, the unit raises ``m_msg_valid`` with
the slot and the descriptor operand OPND, and holds them until
``m_msg_ready``. ``isk_dma`` then reads the operand and delivers its bytes in
order as 64-bit words, byte 0 of the message in bits 7:0 of the first word.
A word moves when ``s_msg_valid`` and ``s_msg_ready`` are both high. The DMA
packs the bytes whatever the operand's alignment on the bus, so every word
but the last is full. The last word has ``s_msg_last`` set and carries its
byte count, 1 to 8, in ``s_msg_bytes``. An empty message is a single word
with ``s_msg_last`` set and a count of 0. The unit reads ``s_msg_bytes`` only
on the last word and ignores the bytes above the count.

A word with ``s_msg_error`` set reports a bus error on the operand and ends
the stream. Its data, count and ``s_msg_last`` are ignored, and the HASH
completes with BUS_ERROR and writes nothing. Once the request has been
taken, the DMA must deliver the stream up to a word with ``s_msg_last`` or
``s_msg_error``, also when the job is killed, because the unit drains the
stream before it completes a killed HASH. The DMA may end a killed job's
stream early with an error word.

The unit takes stream words only after its last field word, so the DMA's
first reads overlap the field reads. It keeps a block buffer beside the
round's message schedule, so the stream fills the next block while the
current one is compressed.

Rounds
^^^^^^

A round takes two cycles. The first forms T1 + d and T1 + T2 in carry-save
form from h + K[t] + W[t], which the previous round summed, and extends the
message schedule by one word. The second resolves a and e with one
carry-propagate add each and sums h + K[t + 1] + W[t + 1] for the next round,
h being g of this one. No stage holds more than one 64-bit carry-propagate
add in series. A block takes 162 cycles: one to load the buffer into the
schedule, 160 for the rounds and one to add the working variables into the
hash value. Padding and the 128-bit length are written into the buffer a
word per cycle after the last message word.

``make syn-sha`` synthesizes the unit alone on ASAP7 at 2,222 ps and prints
the worst setup slack at the slow corner after the floorplan's timing
repair, as ``make syn-lane`` does for a multiplier lane.

A 65,535-byte message with the stream always valid and the operand memory
always ready takes 83,180 cycles from issue to completion, 0.787 bytes per
cycle, as ``make test-sha`` measures. With the polynomial hash the stream
rate stays the same, because the polynomial hash takes 16 bytes in nine
cycles.

Polynomial hash
^^^^^^^^^^^^^^^

The polynomial hash works in GF(2^128) modulo P(x) = x^128 + x^7 + x^2 + x +
1, bit i of a 128-bit value being the coefficient of x^i. The key K is bits
127:0 of register KEY. The stream of L bytes is cut into n = ceil(L / 16)
blocks of 16 bytes, the last one padded with zero bytes, and block B_j is
read as a little-endian integer, byte 0 in bits 7:0. The hash is

  acc_0 = 0, acc_(j+1) = (acc_j + B_j) K for j = 0 to n - 1,
  tag = (acc_n + L) K,

where + is addition in GF(2^128) (exclusive or) and L is the byte count as
a 128-bit value. An empty stream gives zero. The fields are not part of the
polynomial hash. The unit multiplies by K 16 bits of the operand per cycle,
most significant first, so a product takes eight cycles. It collects the
next 16 bytes while a product runs.

Service order and kills
^^^^^^^^^^^^^^^^^^^^^^^

One HASH holds the unit from its first read to its completion. HASHes that
arrive while the unit is busy wait in a queue of 16 entries, one per job
slot, and the unit serves them oldest first, so at most 15 others start
while a HASH waits. ``s_uop_ready`` is low only when the queue is
full, which cannot happen while each job has at most one HASH in flight.
The unit then takes a micro-op in any cycle, and ``isk_seq`` never holds the
AUX port for it.

The unit kills a slot as ``isk_scal`` does, in the cycle in which its ring
aborts or any unit completes one of its micro-ops with a status other than
OK. A killed HASH that waits in the queue completes with ABORTED when it
reaches the head, without reading anything. A running HASH that is killed
finishes the operand read it has started, drains the stream and completes
with ABORTED without writing. A kill that arrives while the digest is being
written lets the writes finish, and the HASH completes with ABORTED.

========================  =========================================
Case                      Status
========================  =========================================
done                      OK
FLEN 3, or POLY without   BAD_OPCODE, nothing read or written
STREAM
error word on the stream  BUS_ERROR, nothing written
killed                    ABORTED
========================  =========================================

Clearing
^^^^^^^^

The unit completes every HASH from one state, whatever its status, and in
that cycle clears the hash value, the working variables, the schedule, the
round's carry-save and partial sums, the block buffer, the message length,
the field beat and every register of the polynomial hash, key included.
Reset clears them too. The next HASH therefore starts from zero, and
``isk_sha_chk`` asserts that all of them are zero whenever the unit is
idle. Nothing in the unit can be read except through its digest and
polynomial hash writes, and ``m_wr_data`` is zero whenever ``m_wr_valid`` is
low.

Long mode
---------

MODEXP works on values of up to 64 words, which do not fit a job register.
Each multiplier lane has a long-operand store and two long contexts, and a
MODEXP binds one long context of one lane for its whole run. The job's
registers only stage its operands and its result. A long operand occupies
eight consecutive registers starting at a multiple of 8, words 0 to 7 of
each (word 8 stays zero): word j of the value is word ``j mod 8`` of
register ``base + j / 8``.

Long store and values
~~~~~~~~~~~~~~~~~~~~~

The store of a lane has 192 rows of 256 bits (four words) in two halves of
96 rows, each a one-port RAM behind ``isk_ram_sp``. A MODEXP whose m has N
<= 16 words binds one half (long context 0 uses rows 0 to 95, long context 1
rows 96 to 191). A longer one binds the whole store through long context 0.
The store holds the values of the bound region. Value v occupies
``ceil(N/4)`` rows from row ``base + v S``, where S is 4 for N <= 16, 8 for
N <= 32 and 16 above, and ``base`` is 96 for long context 1 of a half
binding and 0 otherwise. Row k of a value holds its words 4k to 4k + 3, and
words from N up are zero. A region has 24 values (12 for N > 32). Value 0
holds m, which the program moves in with LMVI before any arithmetic.

Long micro-ops
~~~~~~~~~~~~~~

Long micro-ops travel on the MUL port with the extra fields below and name
store values in ``dst``, ``srca`` and ``srcb`` unless the table says
registers. Every long micro-op of a job goes to its bound long context, and
the long context runs its micro-ops one at a time in the order in which it
accepted them. Each one reports done on the lane's completion port once its
effect is complete: a store value written, the last register write granted,
or its flags known.

=====  ======  =============================================================
Code   Name    Effect
=====  ======  =============================================================
0x38   LBIND   reads word 0 (m') and word 1 (N, bitlen(m)) of register
               ``srca`` into the long context; imm[0] ``WHOLE``: the
               binding takes the whole store
0x39   LMUL    ``dst`` = A B R^-1 mod m with A = value ``srca`` and B =
               value ``srcb``, R = 2^(64 N), fully reduced; imm[0]
               ``ONE``: B is 1. ``dst`` may equal a source
0x3A   LRMOD   ``dst`` = R mod m
0x3B   LDBL    ``dst`` = 2^N A mod m, A = value ``srca``, by N modular
               doublings
0x3C   LCOPY   ``dst`` = value ``srca``
0x3D   LCMP    sets EQ (A = B) and LT (A < B) for values ``srca`` and
               ``srcb``, over N words
0x3E   LMVI    value ``dst`` = registers ``srca`` to ``srca`` + 7; imm[0]
               ``CHECK``: reads all 16 beats and sets CARRY when any word
               from N up is nonzero
0x3F   LMVO    registers ``dst`` to ``dst`` + 7 = value ``srca``; writes
               beats 0 to ``ceil(N/4)`` - 1 in the order of the value's rows
=====  ======  =============================================================

All values that a long micro-op reads are below m, except the source of
LMVI. The doubling, copy, compare and moves take one row or one beat per
cycle.

PRE LCHK (sub-operation 2) reads m from registers ``srca`` to ``srca`` + 7,
checks that m is odd and at least 3 (otherwise status MODULUS) and writes
register ``dst``: word 0 is m' = -m^-1 mod 2^64, word 1 holds N in bits 6:0
and bitlen(m) in bits 28:16, and the other words are zero. It sets ZERO when
N > 16 (the job needs the whole store) and CARRY when N > 32 (the program
uses 3-bit windows).

A LOAD with imm[6] ``LONG`` fills registers ``dst`` to ``dst`` + 7 with the
low ``min(L, 512)`` bytes of its operand and ends with RANGE when a byte
above them is nonzero; with imm[7] ``ELEN`` it also passes that effective
length to ``isk_scal`` on the digest-length channel. A STORE with imm[6]
``LONG`` writes ``ceil(bitlen(m)/8)`` bytes of registers ``srca`` to
``srca`` + 7, taking bitlen(m) from word 1 of register ``srcb``.

SCAL LWIN (sub-operation 6) recodes the next piece of the exponent in
registers ``srca`` to ``srca`` + 7 into stream 0 as fixed windows of imm[7:5]
bits, most significant piece first. With imm[8] ``FIRST`` it starts from the
top. The exponent has ``D = ceil(8 Le / w)`` digits, Le being the effective
length of the last LOAD with ``ELEN``, digit k holding bits ``k w`` to
``k w + w - 1``. A piece is at most 128 digits, and the most significant piece
holds ``D - 128 floor((D - 1) / 128)`` of them. LWIN sets ZERO when no piece
was left to recode, and NEXTD then hands out the piece's digits most
significant first as for SCAL FIXED.

Ports
~~~~~

==================  =========  ====  =========================================
Signal              Direction  Bits  Meaning
==================  =========  ====  =========================================
``m_mul_long``      seq out    1     the MUL micro-op is a long micro-op
``m_mul_op``        seq out    6     its operation
``m_mul_imm``       seq out    8     its immediate bits 7:0
``m_mul_lane``      seq out    2     the bound lane
``m_mul_lctx``      seq out    1     the bound long context
``long_ready``      mmul out   8     bit 2 lane + lctx: that long context can
                                     take a micro-op; falls only in a cycle
                                     in which it takes one
``m_done_fmask``    mmul out   8     per lane: flags that the done sets
``m_done_fval``     mmul out   8     per lane: their values
``ring_long``       regs out   8     ``LONG`` bit of each ring's ``CTRL``
``long_limit``      regs out   4     ``LONG_LIMIT``
``long_used``       ring out   5     ``LONG_USED``
==================  =========  ====  =========================================

``isk_mmul`` is ready for a long micro-op when ``long_ready`` of its target
is set, and for any other when a lane is ready. ``isk_seq`` grants a long
micro-op only when its target's ``long_ready`` is set and no micro-op to the
same target is in the port or was presented in the previous cycle, as for
an AUX unit, so a long micro-op never holds the MUL port.

Long rings
~~~~~~~~~~

A MODEXP holds its job slot for a long time, also while it waits for a lane,
so you should submit MODEXP descriptors on long rings. A ring is long while
``LONG`` is set in its ``CTRL``. ``isk_ring`` marks a job slot as long when it
allocates the slot to a descriptor of a long ring, and ``LONG_USED`` counts the
slots so marked from that allocation until the slot is freed after the
completion record's write response. The mark stays with the slot, so setting or
clearing ``LONG`` while descriptors of the ring are outstanding changes only the
ring's later fetches.

A long ring is eligible to fetch only while ``LONG_USED`` is below
``LONG_LIMIT`` (1 to 15, reset value 4). The fetch arbiter compares the
registered count, and because it grants at most one fetch per cycle and that
fetch counts from the next edge, the count never passes the limit. Rings
without ``LONG`` are not affected, so with the limit reached the other rings
take the free slots, whatever their levels. When you lower ``LONG_LIMIT`` below
``LONG_USED``, long rings wait until enough of their descriptors have
completed. An abort completes the ring's descriptors as usual and frees their
slots, and reset clears the count.

``LONG_USED``, ``FETCH`` and the in-flight count in ``STATUS`` all count a
descriptor from the edge after its fetch grant, which allocates its slot.

Sequencer long mode
~~~~~~~~~~~~~~~~~~~

``isk_seq`` starts a MODEXP in both builds without looking at its context.
The start takes no reference on the context and begins no load, so a
MODEXP whose ignored context field names an invalid or loading context
still runs. Every micro-op of a MODEXP carries ``nw`` = 9 on its port.

Long micro-ops travel on the MUL port. The port has nine targets: target 0
takes short products for any lane, and target ``1 + 2 lane + lctx`` takes
long micro-ops for one long context. A short product may be granted
whenever the port has room, as before. A long micro-op is granted only
toward a long context whose ``long_ready`` was set in the previous cycle,
which has no micro-op in the port and was not presented one in the
previous cycle, the rule that the AUX units follow. ``long_ready`` stays
set until the long context takes a micro-op, so a long micro-op is taken
in the cycle it is presented and never holds the port. A short product
that waits for a lane can still hold the output register, and a long
micro-op granted behind it waits in the skid entry.

``isk_mmul`` must be ready for a presented long micro-op exactly when
``long_ready`` of its target is set. ``isk_seq_chk`` asserts this.

Operands
^^^^^^^^

A long operand names eight registers from a multiple of 8. It counts as
eight sources or eight destinations in the scoreboard: it issues only when
none of the eight has a pending write (and, for a destination, no pending
read), and its issue sets the pending bit or adds a pending read to each of
the eight.

======================  =============================  ================
Micro-op                Reads                          Writes
======================  =============================  ================
LOAD, imm[6] LONG       none                           ``dst`` to +7
STORE, imm[6] LONG      ``srca`` to +7 and ``srcb``    none
PRE LCHK                ``srca`` to +7                 ``dst``, flags
SCAL LWIN               ``srca`` to +7                 stream 0, flags
LBIND                   ``srca``                       none
LMVI                    ``srca`` to +7                 flags with CHECK
LMVO                    none                           ``dst`` to +7
LCMP                    none                           flags
LMUL, LRMOD, LDBL,      none                           none
LCOPY
======================  =============================  ================

Two long micro-ops touch only part of their long operand, and the
sequencer treats them apart, because a register that gets no event would
keep its pending bit or count for ever.

SCAL LWIN reads only the two registers that its piece spans. It adds no
pending reads. Instead it issues only when no register of its group has a
pending read or write, and while it is in flight no other micro-op of the
job that reads or writes a register of the group issues, and no younger
one passes it in the window. Its read events are then known to be its own
and are dropped. The job keeps one LWIN in flight at a time, as for every
SCAL micro-op, and the group is free again at its completion.

LMVO writes only the registers that hold the value's ``ceil(N/4)`` rows. It
sets the pending write of all eight registers, and its completion clears
those that it did not write. To know its completion, LMVO issues only when
none of the job's micro-ops is on a lane, and no other micro-op of the job
goes to the MUL port while it is in flight, so the job's first lane
completion after it is its own. In the MODEXP program it is the last
long micro-op, so this costs nothing.

Every other long operand is read or written in full. LOAD with ``LONG``,
STORE with ``LONG``, PRE LCHK and LMVI report one event with ``final`` for
each of the eight registers.

Store values need no scoreboard. A long micro-op never passes an older
long micro-op of its job in the window, and the long context runs its
micro-ops one at a time in the order it takes them, so every long
micro-op sees the values its predecessors wrote. Short micro-ops may pass
long ones wherever their registers allow, so elliptic-curve style work of
the same job and of other jobs keeps flowing while a long product runs.

Binding
^^^^^^^

The binding table holds one bit per long context, eight in all, set while
a job holds that half of the lane's store. A binding of the whole store
sets both bits of its lane and uses long context 0.

A job asks for a binding while an LBIND is at the head of its window and
the job holds none. The request names the size, the whole store when
imm[0] ``WHOLE`` is set and one half otherwise. Waiting jobs are kept in
the order in which they started to wait, jobs that start in the same cycle
in slot order. In each cycle the table serves only the oldest waiter, and
only when a region of its size is free. A younger waiter that would fit
waits behind it, so a job that needs a whole store is never passed by a
stream of half bindings. Jobs that hold a binding always run to their end,
so the oldest waiter is served at the latest when the bindings ahead of it
are released.

The table picks a region for a half binding in this order:

1. a free half of a lane whose other half is bound, lowest lane first,
2. otherwise a free half of a free lane, lowest lane and half first.

A whole binding takes the lowest lane whose two halves are free. Packing
halves into shared lanes keeps whole lanes free for jobs that need a whole
store.

The grant is a register that reaches the job in the next cycle, with the
lane and long context in shared registers. The job keeps them, and its
LBIND and every later long micro-op carry them in ``m_mul_lane`` and
``m_mul_lctx``. A long micro-op of a job that holds no binding is not
offered.

Release
^^^^^^^

The table frees the region of a job in the cycle in which the job is
reported done. A job is done when its program has ended or it was killed,
none of its micro-ops is in flight and, in build F, its SCRUB has
completed. A killed MODEXP therefore keeps its region until its last long
micro-op has reported done, because units never cancel work. Each binding
is released exactly once.

A killed job that waits for LBIND drops its request in the cycle after the
kill and leaves the queue. A grant that was already on its way still
arrives, and the job then holds that region until it is reported done one
cycle later. The job reports done only when it neither requests nor
receives a grant.

Build F
^^^^^^^

A LOAD with imm[7] ``ELEN`` brings the exponent. In build F its issue marks
the job as secret-bearing, as KLD, KST, RND and SCAL BLIND do, so that
``isk_seq`` issues a SCRUB of the job's registers once the job has ended
or been killed and drained, and reports the job done after the SCRUB.
``isk_secret_chk`` counts the registers that such a LOAD writes as secret
and asserts that a STORE reads none of them and that none is left when the
job is done.

Checks
^^^^^^

``isk_seq_chk`` and the checkers it binds into ``isk_seq_window`` and
``isk_seq_bind`` assert the following in every test that contains the
sequencer.

==========================  ======================================================
Assertion                   Statement
==========================  ======================================================
``region_bound_once``       a grant takes only regions that no job holds
``release_by_owner``        a release frees only regions its job holds
``grant_unbound_job``       a job is granted only while it holds no binding
``release_at_done``         a job's binding is released in the cycle it is
                            reported done, and only then
``long_to_bound_target``    a presented long micro-op goes to its job's binding
``long_ready_contract``     ``isk_mmul`` takes a long micro-op exactly when its
                            target is ready
``long_in_order``           no long micro-op issues while an older long
                            micro-op of its job waits in the window
``oldest_first``            the served waiter has waited longest, or as long with
                            a lower slot
==========================  ======================================================

Lane long mode
~~~~~~~~~~~~~~

Each lane of four-word chunks carries the long mode in ``isk_mmul_long``: two
long contexts (``isk_mmul_lctx``), the long-operand store, the accumulator
banks (``isk_mmul_tacc``) and, per long context, a row engine
(``isk_mmul_lrow``). A lane built with another chunk size (the reduced layout
lane) has no long mode, and its ``long_ready`` stays low.

Long contexts
^^^^^^^^^^^^^

A long context takes a micro-op into a queue of two whenever the queue has
room, so ``long_ready`` falls only in a cycle in which it takes one, and the
next product can be offered the cycle the previous one is accepted. The
context runs one micro-op at a time in accept order. LBIND keeps m', N and
the ``WHOLE`` bit. The operand memory transfers of LBIND, LMVI and LMVO run in
``isk_mmul_lmove``, which masks the words of LMVI from N up and passes the
rows of LMVO through a four-entry buffer, so that store reads never wait for
the write grant. The context keeps the rows of m in flops (16 rows for long
context 0, 4 for long context 1) and refreshes them on every store write to
value 0, so m must be value 0 of the region. Neither a product, a doubling nor
the output stage reads m from the store.

Long store
^^^^^^^^^^

The two halves are ``isk_ram_sp`` instances of 96 rows of 256 bits. Long
context 0 drives half 0, and half 1 as well while it holds the whole store.
Long context 1 drives half 1. Since each context owns its half, the two
contexts never wait for each other at the store.

Accumulator banks
^^^^^^^^^^^^^^^^^

The running product T of a long context is held in flops as four banks,
bank b holding the words whose position is b modulo 4, each word a sum and a
carry of 64 bits. A lane has 64 word positions. Long context 0 uses
positions 0 to 4 ceil(N/4) - 1, long context 1 positions 32 to 47. Instead of
shifting T after each iteration, the context moves its window base by one
position modulo 4 ceil(N/4), so any four consecutive words sit in four
different banks and a step reads and writes each bank once.

A step adds its five-word product to the four window words. The words above
the window (66 bits of sum and carry) carry into the next step of the same
pass. After the last chunk of a pass they become the top word of the
context, which the next pass adds in place of the stale word. The carry of
the dropped low word and the next low word for the side path are kept per
context after M-chunk 0. The window is read four cycles after the grant,
merged a cycle later with the product (a carry-save merge of eight rows, no
carry-propagate add) and written back a cycle after that.

Turn sharing
^^^^^^^^^^^^

A long step takes a turn in which no phase issues a step. While a long
product runs, phases 4 and 5 take no new elliptic-curve product, so they
drain within one product and their turns go to long steps. Phases 0 to 3 are
never delayed by long work. The two long contexts of a lane alternate when
both have a step ready.

A long context lets a step enter only while fewer than max(ceil(N/4) - 1, 1)
of its steps entered in the previous five cycles. This covers the bank
write-back, the low word for the side path and the quotient word, so steps
run back to back from N = 25 (ceil(N/4) at least 7) and leave gaps for the
other context or for the phases below that.

Serial tail
^^^^^^^^^^^

After its last step, a product waits 6 cycles for the step to leave the
array. The row engine then reads the ceil(N/4) rows of T twice, one row per
cycle. The first pass resolves the carries and subtracts m to learn whether
T is at least m. The second pass resolves them again and writes T or T - m to
the destination rows. Both passes always run, so the tail depends only on N.
The row engine has five stages, each with at most one 64-bit carry-propagate
add (carry-select words chained by multiplexers).

Other operations
^^^^^^^^^^^^^^^^

====== ===================================================================
Op     Sequence
====== ===================================================================
LBIND  one register read (beat 0 of ``srca``)
LMVI   16 beats read, rows below ceil(N/4) written with words from N up
       cleared; with ``CHECK`` the done carries CARRY
LMVO   ceil(N/4) beats written, final on beat 1 of each register and on the
       last beat
LCOPY  read and write of each row, two cycles per row
LCMP   B and A rows read in turn, A - B in the row engine, EQ and LT
LDBL   A copied into the context's accumulator positions, N doublings,
       then the rows written to the destination
LRMOD  seed 2^(64 (N - 1)), which is below m, then 64 doublings
====== ===================================================================

A doubling keeps both candidates, 2x in the sum half and 2x - m in the carry
half of each accumulator word, and picks one after the last row, so a
doubling takes ceil(N/4) + 7 cycles whatever the value.

Long operands in the DMA
~~~~~~~~~~~~~~~~~~~~~~~~

A LOAD with imm[6] ``LONG`` runs on the long load engine of ``isk_dma``
instead of the element load contexts. It reads the whole operand of L bytes
named by imm[1:0], at any byte address, and writes registers ``dst`` to
``dst`` + 7 (``dst`` a multiple of 8). Word j of the value goes to word
``j mod 8`` of register ``dst + j / 8``. All three beats of each register are
written, in the order of the registers and their beats, so words above the
value and word 8 of every register are zero. The imm[3:2] and imm[5:4]
fields of an element load are ignored.

The low ``Le = min(L, 512)`` bytes form the value. The engine reads the
leading ``L - Le`` bytes as well and ends the load with RANGE when one of
them is nonzero, so an operand of up to 65,535 bytes costs one beat per
16 bytes. Bursts are at most 16 beats long and never cross a 4 KB page. The
long engine shares the read arbiter and its limit of 8 outstanding bursts with
the element loads and descriptor fetches, and uses AXI id 4. One long load
runs at a time, and up to four wait in its queue. The engine realigns each
read beat into 16-byte groups of the value as it arrives, at one beat per
cycle, and stages the value in two 16 x 128-bit RAMs, even and odd groups, so
that the 24 register beats follow at one beat per cycle.

With imm[7] ``ELEN`` the engine sends Le on the digest-length channel to
``isk_scal`` before it reports done. An empty operand (L = 0) gives the value
0 and Le = 0. The status is BUS_ERROR when any beat failed, else RANGE when a
leading byte was nonzero, else OK. Each failing beat is reported with the
start address of its burst, as for element loads. The registers are written
whatever the status.

A STORE with imm[6] ``LONG`` runs on the long store engine. It first reads
word 1 of register ``srcb`` and takes bitlen from bits 28:16, then reads beats
0 and 1 of registers ``srca`` to ``srca`` + 7. It writes ``n = ceil(bitlen/8)``
bytes, big-endian, at the result address plus ``imm[3:0] x n``, with byte
strobes, in bursts of at most 16 beats that never cross a 4 KB page, on AXI
id 4, within the master's limit of 4 outstanding writes. A bitlen above 4,096
is taken as 4,096 and a bitlen of 0 as 8. While a long store waits to start
or sends, it owns the write channels and the register read port, so the
element store engine finishes its current store or record first and takes no
new one until the long store has sent its last beat. The long store then
hands the channels back and waits for its own responses. The status is
BUS_ERROR when any write response failed, each failing burst being reported
with its address.

The opcode's srcb field reaches ``isk_dma`` on the ``s_uop_srcb`` port.

=====================  =====================================================
Store or load          Engine, transfers
=====================  =====================================================
LOAD, ``LONG``         long load engine, ``ceil((L + a mod 16) / 16)`` read
                       beats, 24 register write beats
LOAD, ``LONG ELEN``    as above, then one digest-length message of Le
STORE, ``LONG``        long store engine, 17 register read beats,
                       ``ceil((n + a mod 16) / 16)`` write beats
=====================  =====================================================

Staging clear
^^^^^^^^^^^^^

The staging RAMs keep the last long operand they held, which can be a
MODEXP's secret exponent. In build F the engine therefore clears both RAMs
after every long load. Once the last of the 24 register beats is written, a
walker writes zero to one row of both RAMs per cycle, 16 cycles in all, and
only then does the load report done. The walker also runs after reset and
after each ``zeroize`` pulse that ``isk_regs`` sends for ``ZEROIZE`` in
``KEY_CTRL``. A zeroize that arrives during a load is served by that load's
own walk.

The walker uses the RAM wrapper's one port and runs only between loads. The
next long load waits in the queue until the walk has ended, so a walk delays
it by at most 16 cycles and never changes the order of the queue. Every long
load takes the same 16 extra cycles whatever its value, so MODEXP's cycle
count still depends only on its lengths. Build V has no walker, and the RAMs
keep their last contents there.

``isk_dma_lrd_chk`` models both RAMs from their write port, since the flop
and macro branches of ``isk_ram_sp`` cannot be read alike. A row is unknown
until its first write. In build F it asserts that every row is known and zero
whenever the engine is idle and whenever a long load reports done. A job's
completion record follows the done of its last long load, so none of its
operand bytes is left in the RAMs when the record is written.

Long modulus check
~~~~~~~~~~~~~~~~~~

PRE LCHK (imm[3:0] = 2) reads beats 0 and 1 of registers ``srca`` to
``srca`` + 7, 16 beats in all, and keeps only the low word of m and the top
nonzero word with its index as the beats arrive. It then finds bitlen(m) and
``N = ceil(bitlen(m) / 64)``, checks that m is odd and at least 3, and runs
the Hensel iteration of MODCHK for m' = -m^-1 mod 2^64, one bit per cycle. It
writes register ``dst``: word 0 holds m', word 1 holds N in bits 6:0 and
bitlen(m) in bits 28:16, and the other words are zero. The done carries the
flag mask ZERO | CARRY with ZERO = (N > 16) and CARRY = (N > 32). An even m
or an m below 3 completes with MODULUS, writes nothing and sets no flag.
An LCHK takes about 16 read beats, 3 cycles, 64 Hensel steps and 3 write
beats.

``isk_pre`` runs HN and HASSE in ``isk_pre_form``, which shares one 64-bit
adder between three word-serial steps. It forms hn - p - 1 over nine words
and negates it when it is negative, squares the magnitude of p + 1 - hn and, when it is
needed, n by most-significant-bit-first shift and add into a ten-word
accumulator (ten cycles a bit over 320 bits), and compares the square with
4 p or 16 p formed by wiring. A magnitude of p + 1 - hn or an n of more than five words
decides the check at once, since then the square exceeds 4 p or 16 p for
every p of up to 521 bits. HN takes 80 cycles and HASSE at most about 6,500.
The modulus table port switches between p and n, with one wait cycle after
each switch.

``isk_pre`` reports its flags on ``m_done_fmask`` and ``m_done_fval``, which
are zero for MODCHK and ACLASS.

Long exponent windows
~~~~~~~~~~~~~~~~~~~~~

SCAL LWIN (imm[3:0] = 6) recodes the exponent in registers ``srca`` to
``srca`` + 7 into fixed windows of w = imm[7:5] bits, 3 or 4, in stream 0 of
the job. Other widths complete with BAD_OPCODE. The scalar unit keeps two
values per job slot: Le, from the last digest-length message of the slot and
capped at 512, and a piece cursor. With imm[8] ``FIRST`` the cursor starts at
the top piece. Each LWIN takes the piece under the cursor and moves the
cursor one piece down.

The exponent has ``D = ceil(8 Le / w)`` digits, digit k holding bits ``k w``
to ``k w + w - 1``, and bits from ``8 Le`` up count as zero whatever the
registers hold. Piece p holds digits ``128 p`` up, 128 of them except the
top piece, which holds ``D - 128 floor((D - 1) / 128)``. A piece of w = 4 is
one register (512 bits). A piece of w = 3 is 384 bits starting at word
``6 p``, which can span two registers. LWIN reads beats 0 and 1 of the two
registers that can hold the piece, masks the bits from ``8 Le`` up, and hands
the piece to the recoder of SCAL FIXED. NEXTD then returns the piece's digits
most significant first, with DZERO for a zero digit and DEND after the last
one, as for SCAL FIXED.

LWIN completes with the flag mask ZERO. ZERO is set when no piece was left
(D = 0, or every piece taken), and the stream is then empty, so the next
NEXTD returns DEND. The time from issue to done depends on Le, w and the
cursor only: the unit reads the same registers and runs one recoder step per
digit whatever the exponent's bits.

=========================  ===============================================
Le (bytes)                 Pieces of w = 4, pieces of w = 3
=========================  ===============================================
0                          0, 0
1 to 64                    1, 1 or 2 (2 above 48)
65 to 128                  2, 2 or 3 (3 above 96)
512                        8, 11
=========================  ===============================================
