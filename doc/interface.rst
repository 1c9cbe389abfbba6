Interface specification
=======================

Ishikawa-PKA executes elliptic-curve jobs that software places as 64-byte
descriptors in rings in host memory. You configure the engine and its rings
through the 32-bit AXI4-Lite port, and the engine reads descriptors and
operands and writes results and 16-byte completion records through its
128-bit AXI4 master port. Every ring has its own level interrupt.

This document specifies build V (``isk_top_v``). All multi-byte register
fields are little-endian; operands and results in host memory are big-endian
byte strings.

Ports
-----

=====================  =========  =====  =====================================
Port                   Direction  Width  Description
=====================  =========  =====  =====================================
``clk``                in         1      clock, 450 MHz target
``rst_n``              in         1      synchronous reset, active low
``s_axil_awaddr``      in         12     write address (byte address)
``s_axil_awvalid``     in         1
``s_axil_awready``     out        1
``s_axil_wdata``       in         32
``s_axil_wstrb``       in         4      byte lanes written
``s_axil_wvalid``      in         1
``s_axil_wready``      out        1
``s_axil_bresp``       out        2      always OKAY
``s_axil_bvalid``      out        1
``s_axil_bready``      in         1
``s_axil_araddr``      in         12     read address
``s_axil_arvalid``     in         1
``s_axil_arready``     out        1
``s_axil_rdata``       out        32
``s_axil_rresp``       out        2      always OKAY
``s_axil_rvalid``      out        1
``s_axil_rready``      in         1
``m_axi_aw*``          out/in     --     ``awid`` (4), ``awaddr`` (64),
                                         ``awlen`` (8), ``awsize`` (3),
                                         ``awburst`` (2), ``awvalid``,
                                         ``awready``
``m_axi_w*``           out/in     --     ``wdata`` (128), ``wstrb`` (16),
                                         ``wlast``, ``wvalid``, ``wready``
``m_axi_b*``           in/out     --     ``bid`` (4), ``bresp`` (2),
                                         ``bvalid``, ``bready``
``m_axi_ar*``          out/in     --     ``arid`` (4), ``araddr`` (64),
                                         ``arlen`` (8), ``arsize`` (3),
                                         ``arburst`` (2), ``arvalid``,
                                         ``arready``
``m_axi_r*``           in/out     --     ``rid`` (4), ``rdata`` (128),
                                         ``rresp`` (2), ``rlast``,
                                         ``rvalid``, ``rready``
``irq``                out        8      one level interrupt per ring
=====================  =========  =====  =====================================

The AXI4 master issues INCR bursts of 16-byte beats (``awsize`` and
``arsize`` are 4), keeps at most 8 reads and 4 writes outstanding, and never
lets a burst cross a 4 KB boundary. Read responses may return in any order
across IDs. Cache, protection, lock and QoS signals are not present; tie them
to their defaults in the interconnect. SLVERR and DECERR are handled as
described under `Errors`_.

Register map
------------

Registers are 32 bits wide at 4-byte aligned offsets. Byte strobes are
honored. A read of an unmapped offset returns zero and a write to it is
ignored; both complete with OKAY.

Global registers
~~~~~~~~~~~~~~~~

========  =================  ======  ========================================
Offset    Name               Access  Description
========  =================  ======  ========================================
0x000     ``ID``             RO      0x49534B50
0x004     ``VERSION``        RO      0x00010000
0x008     ``BUILD``          RO      bit 0: full build (0 in build V);
                                     bits 11:8: rings (8); bits 20:16: job
                                     slots (16); bits 28:24: contexts (16)
0x010     ``CTX_STATE``      RO      two bits per context, context k at bits
                                     2k+1:2k: 0 INVALID, 1 LOADING, 2 VALID
0x014     ``CTX_BUSY``       RO      bit k: context k is referenced by a
                                     running job
0x018     ``CTX_INVAL``      WO      write a mask: every context in the mask
                                     that is not LOADING and not busy becomes
                                     INVALID; the others are refused
0x01C     ``CTX_REFUSED``    RO      the refused mask of the last
                                     ``CTX_INVAL`` write
0x020     ``IRQ_STATUS``     RO      bit r: level of ``irq[r]``
========  =================  ======  ========================================

Offsets 0x030 to 0x0FC are reserved for the error log and interrupt
coalescing and read as zero.

Ring registers
~~~~~~~~~~~~~~

Ring r has its registers at 0x100 + 0x40 r.

========  =================  ======  ========================================
Offset    Name               Access  Description
========  =================  ======  ========================================
+0x00     ``SQ_BASE_LO``     RW      descriptor ring base, bits 31:6 (bits
                                     5:0 read as zero)
+0x04     ``SQ_BASE_HI``     RW      descriptor ring base, bits 63:32
+0x08     ``CQ_BASE_LO``     RW      completion ring base, bits 31:4 (bits
                                     3:0 read as zero)
+0x0C     ``CQ_BASE_HI``     RW      completion ring base, bits 63:32
+0x10     ``SIZE``           RW      bits 12:0: entries, 2 to 4,096 (a
                                     smaller value is stored as 2, a larger
                                     one as 4,096); reset value 2
+0x14     ``CTRL``           RW      bit 0 ``ENABLE``; bit 1 ``ABORT`` (write
                                     1, reads 0); bit 4 ``LEVEL`` (1 high);
                                     bits 11:8 weight minus one; bits 15:12
                                     in-flight limit minus one
+0x18     ``PROD``           RW      producer index: bits 11:0 index, bit 12
                                     wrap
+0x1C     ``FETCH``          RO      fetch index, same format
+0x20     ``COMP``           RO      completion index, same format
+0x24     ``STATUS``         RO      bits 1:0 state (0 stopped, 1 running,
                                     2 aborting); bits 12:8 descriptors
                                     accepted and not yet completed
+0x28     ``IRQ``            RW1C    bit 0 ``CPL``: a completion record was
                                     written; bit 1 ``CPL_ERR``: a completion
                                     record write failed
+0x2C     ``IRQ_EN``         RW      enables for the bits of ``IRQ``
========  =================  ======  ========================================

All ring registers reset to zero except ``SIZE``. ``irq[r]`` is high while
``IRQ & IRQ_EN`` of ring r is nonzero.

The base registers and ``SIZE`` can be written only while the ring is stopped
with no accepted descriptor outstanding; writes at other times are ignored. A
write to ``SIZE`` that is accepted also sets ``PROD``, ``FETCH`` and ``COMP``
to zero.

Rings
-----

An index runs from 0 to ``SIZE`` - 1, and its wrap bit toggles every time the
index passes from ``SIZE`` - 1 back to 0. Descriptor i of a ring is at
``SQ_BASE`` + 64 i, and its completion record is written to ``CQ_BASE`` +
16 i. The ring is empty when ``PROD`` equals ``FETCH`` (index and wrap).
Software owns the entries from ``COMP`` up to ``PROD`` and must never let
``PROD`` run more than ``SIZE`` entries ahead of ``COMP``.

To submit work you write descriptors at ``PROD`` and onwards, then write the
new ``PROD``. A ring fetches while it is running (``ENABLE`` set), its
``PROD`` differs from its ``FETCH``, fewer than its in-flight limit of its
descriptors are accepted and not completed, and a job slot is free. A
descriptor is accepted when its fetch is issued, and ``FETCH`` advances at
that point. Every accepted descriptor completes exactly once, and ``COMP``
advances when the write of its record has its response.

Arbitration between rings is strict by level: a ring of the high level is
served whenever one is eligible. Within a level, rings share fetches by
weighted round-robin: the ring holding the turn may take up to its weight of
consecutive fetches before the turn passes to the next eligible ring of that
level.

Clearing ``ENABLE`` stops fetching at once. Descriptors already accepted run
and complete normally. Writing ``ABORT`` puts a ring with accepted
descriptors outstanding into the aborting state: fetching stops, every
running job of the ring is killed, and every accepted descriptor without a
record completes in order with status ABORTED. The ring then stops and its
``ENABLE`` bit is cleared. An abort of a ring with nothing outstanding only
clears ``ENABLE``.

Descriptor
----------

=========  ======  ===========================================================
Bytes      Field   Description
=========  ======  ===========================================================
0          opcode  operation, see `Operations`_
1          ctx     context number in bits 3:0
2          key     key slot (build F; ignored in build V)
3          flags   bit 0 ``MOD_N``: raw field command works mod n; bit 1
                   ``Y_ODD``: decompression returns the odd root
4..11      len     byte lengths of operands 0 to 3, 16 bits each
12..15     --      reserved, ignored
16..23     tag     user tag, copied to the completion record
24..55     addr    byte addresses of operands 0 to 3, 64 bits each
56..63     result  byte address of the result
=========  ======  ===========================================================

Completion record
-----------------

=======  ======  =============================================================
Bytes    Field   Description
=======  ======  =============================================================
0..7     tag     the descriptor's user tag (zero after a descriptor read error)
8        status  see `Status codes`_
9        opcode  the descriptor's opcode (zero after a descriptor read error)
10..11   index   the descriptor's index in bits 11:0 and its wrap bit in bit 12
12..15   --      zero
=======  ======  =============================================================

Operands and results
--------------------

An operand is a big-endian byte string of any length at any byte address. A
value must fit the word count of its modulus (``ceil(bitlen/64)`` 64-bit
words): a nonzero byte above that is an operand out of range, and so is a
value that is not below its modulus where the operation needs a field element.
A point operand is one string holding x followed by y, split at half its
length, so its length must be even. A signature is one string holding r
followed by s.

A digest of L bytes is truncated to the bit length of n: its value e is the
leftmost ``min(8 L, bitlen(n))`` bits of the string, reduced once mod n. A
64-byte digest on P-521 is therefore not shifted, and a 66-byte one is
shifted right by 7 bits.

A result is written as big-endian strings of exactly ``ceil(bitlen(m)/8)``
bytes per element at the result address, element k at offset k times that
length, with byte strobes, so it may start at any byte. m is p for field
elements and coordinates, and n for scalars. Every result write has its
response before the job's completion record is written.

Operations
----------

``m`` is p, or n when the descriptor sets ``MOD_N``.

=====  ===========  ===================================  ======================
Code   Name         Operands                             Result
=====  ===========  ===================================  ======================
0x01   CTX_LOAD     0: p; 1: a then b; 2: Gx then         none
                    Gy; 3: n
0x02   VERIFY       0: Qx then Qy; 1: r then s;          status OK or
                    2: digest                            SIG_INVALID
0x03   KEY_CHECK    0: Qx then Qy                        status
0x04   DECOMPRESS   0: x                                 x, y
0x10   FADD         0: a; 1: b                           a + b mod m
0x11   FSUB         0: a; 1: b                           a - b mod m
0x12   FMUL         0: a; 1: b                           a b mod m
0x13   FSQR         0: a                                 a^2 mod m
0x14   FINV         0: a (nonzero)                       a^-1 mod m
0x15   FEXP         0: a; 1: e                           a^e mod m
0x20   PADD         0: P; 1: Q                           P + Q
0x21   PDBL         0: P                                 2 P
0x22   PCHECK       0: P                                 status
0x23   PMUL         0: P; 1: k                           k P
0x24   PMUL2        0: P; 1: s; 2: Q; 3: t               s P + t Q
=====  ===========  ===================================  ======================

Every other opcode completes with BAD_OPCODE, including the build-F
operations 0x30 (SIGN), 0x31 (ECDH) and 0x32 (KEYGEN).

CTX_LOAD checks that p and n are odd, that p has 160 to 521 bits and n at
least 160 bits and at most one bit more than p, that a, b, Gx and Gy are below
p, that 4a^3 + 27b^2 is not zero mod p and that G is on the curve. It then
derives the Montgomery constants and a table of odd multiples of G. Any
failed check ends the load with CTX_PARAM.

VERIFY follows ECDSA: r and s must fit the word count of n and lie in 1 to
n - 1 (otherwise SIG_INVALID), Q must have coordinates below p (otherwise
RANGE) and lie on the curve (otherwise NOT_ON_CURVE), and the signature is
valid when the x-coordinate of u1 G + u2 Q, reduced mod n, equals r. A point
at infinity is SIG_INVALID.

KEY_CHECK and PCHECK check the coordinate range and the curve equation. PADD,
PDBL, PMUL and PMUL2 make the same checks on every point operand, and their
scalars k, s and t must be below n (otherwise RANGE). FEXP takes any exponent
that fits the word count of m. FINV of zero gives RANGE. DECOMPRESS needs
p = 3 mod 4 (otherwise CTX_PARAM) and gives NOT_SQUARE when x is not the
x-coordinate of a point. Point results at infinity give INFINITY.

A job that ends with any status but OK writes no result, except that a job
ending with BUS_ERROR or ABORTED may have written part of its result. When a
descriptor has several faults, it completes with the status of one of them,
and which one is free.

Status codes
------------

=====  ================  =====================================================
Code   Name              Meaning
=====  ================  =====================================================
0      OK                done
1      SIG_INVALID       signature invalid, including r or s out of range
2      RANGE             operand out of range or malformed length
3      NOT_ON_CURVE      point not on the curve
4      NOT_SQUARE        no square root
5      INFINITY          result at infinity
6      CTX_INVALID       context not VALID
7      CTX_BUSY          CTX_LOAD on a context that is LOADING or in use
8      CTX_PARAM         curve parameters rejected
9      KEY_EMPTY         key slot empty (build F)
10     BAD_OPCODE        opcode not supported by this build
11     DESC_ERROR        the descriptor read failed
12     BUS_ERROR         an operand read or result write failed
13     ABORTED           the ring was aborted
=====  ================  =====================================================

Contexts
--------

The engine holds 16 curve contexts. Each is INVALID, LOADING or VALID and is
referenced by every running job that names it. A CTX_LOAD that starts sets
its context LOADING; it ends VALID on success and INVALID with any other
status, including a kill by a bus error or an abort. A rejected CTX_LOAD
changes nothing.

Concurrency and ordering
------------------------

The engine defines the outcome wherever two requests meet:

- Jobs of one ring start in ring order, and their records are written in ring
  order. Records of different rings are written in any order.
- A CTX_LOAD starts only after every older descriptor of its ring has
  completed, and no younger descriptor of its ring starts before the load has
  completed. Younger descriptors may be fetched meanwhile.
- Across rings there is no ordering. A job that starts while its context is
  LOADING or INVALID completes with CTX_INVALID. A CTX_LOAD on a context that
  a job of any ring references completes with CTX_BUSY.
- A ``CTX_INVAL`` write and a job start that meet on one context in the same
  cycle: the start wins and the invalidate is refused.
- A job's results are written before its completion record. The order of
  result writes of different jobs to overlapping memory is free.
- A write to ``PROD`` is seen by the fetch logic in the next cycle; a
  descriptor that software writes after its ``PROD`` write may be fetched
  stale.
- An s_axil read accepted in the same cycle as a write to the same register
  returns the value before the write.

Errors
------

SLVERR or DECERR on an operand read or a result write kills only the affected
job, which completes with BUS_ERROR. An error on a descriptor read completes
that descriptor with DESC_ERROR. An error on a completion record write sets
``CPL_ERR`` in the ring's ``IRQ`` register; the ring's ``COMP`` still
advances and the ring goes on.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low, no port
accepts a transfer: ``s_axil_awready``, ``s_axil_wready`` and
``s_axil_arready`` are low, and every ``m_axi`` valid is low. Reset stops and
disables every ring, sets every index to zero, invalidates every context,
clears every interrupt and sets every register to its reset value.
Transactions outstanding on ``m_axi`` at reset are abandoned, because the
interconnect is expected to share the reset. The first s_axil access in the
cycle after ``rst_n`` rises is accepted.

Rules for build F
-----------------

Build F is not part of this release, but two of its rules are fixed already
because they shape build V's design:

- A zeroize command that arrives while an s_key message is in progress
  discards that message: the remaining words are consumed up to the word
  flagged last, nothing is written and the slot is not marked valid. A key
  written wholly after the command is kept.
- The raw k P command runs on the variable-time path of build V, because its
  scalar is a public descriptor operand. Only signing, ECDH and key
  generation use the blinded constant-time path.

