Interface specification
=======================

Ishikawa-PKA executes elliptic-curve jobs that software places as 64-byte
descriptors in rings in host memory. You configure the engine and its rings
through the 32-bit AXI4-Lite port, and the engine reads descriptors and
operands and writes results and 16-byte completion records through its
128-bit AXI4 master port. Every ring has its own level interrupt.

There are two builds. Build V (``isk_top_v``) verifies signatures and runs
the raw field and point commands and RSA modular exponentiation. Build F
(``isk_top_f``) adds signing, key
agreement, key generation, a key store loaded from a root of trust and an
entropy input, and runs every operation that touches a private key in
constant time. Everything below applies to both builds unless it is marked
build F. All multi-byte register fields are little-endian. Operands and
results in host memory are big-endian byte strings, except those of the
EdDSA and XDH operations, which use the little-endian encodings of RFC 8032
and RFC 7748.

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

Build F adds two input streams. Both transfer a word when valid and ready are
high in the same cycle, and ready may depend on valid.

=====================  =========  =====  =====================================
Port                   Direction  Width  Description
=====================  =========  =====  =====================================
``s_key_data``         in         64     key message word
``s_key_last``         in         1      last word of a key message
``s_key_valid``        in         1
``s_key_ready``        out        1
``s_rng_data``         in         64     entropy word
``s_rng_valid``        in         1
``s_rng_ready``        out        1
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
0x004     ``VERSION``        RO      bits 31:16: major release (1); bits
                                     15:0: minor release (1); reads
                                     0x00010001 in release 1.1 (0x00010000
                                     in release 1.0)
0x008     ``BUILD``          RO      bit 0: full build (1 in build F);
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
0x030     ``ERR_STATUS``     RO      bits 4:0 records in the error log (0 to
                                     16); bit 8 ``OVERFLOW``: a record was
                                     lost since the last clear; bits 31:16
                                     records lost since the last clear,
                                     saturating at 65,535
0x034     ``ERR_INFO``       RO      the oldest record, see `Error log`_;
                                     zero when the log is empty
0x038     ``ERR_ADDR_LO``    RO      the oldest record's address, bits 31:0
0x03C     ``ERR_ADDR_HI``    RO      the oldest record's address, bits 63:32
0x040     ``ERR_CTRL``       WO      bit 0 ``POP``: remove the oldest record;
                                     bit 1 ``CLEAR``: clear ``OVERFLOW`` and
                                     the lost count
0x044     ``COAL_TICK``      RW      bits 15:0: clock cycles per coalescing
                                     tick, minus one; reset value 449 (one
                                     microsecond at 450 MHz)
0x048     ``LONG_LIMIT``     RW      bits 3:0: job slots that descriptors
                                     of long rings may hold, 1 to 15 (a
                                     write of 0 is stored as 1); reset
                                     value 4
0x04C     ``LONG_USED``      RO      bits 4:0: job slots held by
                                     descriptors fetched from long rings
0x050     ``KEY_VALID``      RO      build F: bit k: key slot k holds a key
0x054     ``KEY_CTRL``       WO      build F: bit 0 ``ZEROIZE``: erase every
                                     key slot; bit 1 ``CLEAR``: clear the
                                     message error fields of ``KEY_STATUS``
0x058     ``KEY_STATUS``     RO      build F: bit 0 ``BUSY``: the zeroize
                                     walker runs; bit 1 ``MSG_ERR``: a
                                     malformed s_key message was dropped
                                     since the last clear; bits 6:4 reason of
                                     the last dropped message; bits 15:8
                                     messages dropped since the last clear,
                                     saturating at 255; bits 23:16 slot field
                                     of the last dropped message
========  =================  ======  ========================================

The write-only registers (``CTX_INVAL``, ``ERR_CTRL`` and ``KEY_CTRL``) read
as zero, and so do the other offsets below 0x100. In build V the key
registers read as zero and ignore writes.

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
                                     write's bits 12:0 are clamped to that
                                     range, and its bits 31:13 are
                                     ignored); reset value 2
+0x14     ``CTRL``           RW      bit 0 ``ENABLE``; bit 1 ``ABORT`` (write
                                     1, reads 0); bit 4 ``LEVEL`` (1 high);
                                     bit 5 ``LONG`` (long ring); bits 11:8
                                     weight minus one; bits 15:12 in-flight
                                     limit minus one
+0x18     ``PROD``           RW      producer index: bits 11:0 index, bit 12
                                     wrap
+0x1C     ``FETCH``          RO      fetch index, same format
+0x20     ``COMP``           RO      completion index, same format
+0x24     ``STATUS``         RO      bits 1:0 state (0 stopped, 1 running,
                                     2 aborting); bits 12:8 descriptors
                                     accepted and not yet completed
+0x28     ``IRQ``            RW1C    bit 0 ``CPL``: completions reached the
                                     coalescing threshold or timeout; bit 1
                                     ``CPL_ERR``: a completion record write
                                     failed; bit 2 ``ERR``: an error record
                                     of this ring was logged
+0x2C     ``IRQ_EN``         RW      enables for the bits of ``IRQ``
+0x30     ``COAL``           RW      bits 12:0 ``COUNT``: completion count
                                     threshold (0 acts as 1); bits 31:16
                                     ``TIMEOUT``: timeout in ticks (0: no
                                     timeout); reset value 0x0000_0001
+0x34     ``PENDING``        RO      bits 12:0: completions not yet
                                     acknowledged, saturating at 4,096
========  =================  ======  ========================================

All ring registers reset to zero except ``SIZE`` and ``COAL``. ``irq[r]`` is
high while ``IRQ & IRQ_EN`` of ring r is nonzero.

The base registers and ``SIZE`` can be written only while the ring is stopped
with no accepted descriptor outstanding; writes at other times are ignored. A
write to ``SIZE`` that is accepted also sets ``PROD``, ``FETCH`` and ``COMP``
to zero.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

Every completion record that a ring writes, successful or not and including
the records of an abort, adds one to the ring's ``PENDING`` count. ``CPL`` is
set when ``PENDING`` reaches ``COUNT``, or when ``TIMEOUT`` ticks have passed
since ``PENDING`` last rose from zero and ``PENDING`` is still nonzero. A tick
is ``COAL_TICK`` + 1 clock cycles, counted by one free-running prescaler
shared by all rings. With the reset values (``COUNT`` 1, ``TIMEOUT`` 0)
``CPL`` is set by every completion.

In the timing rules below, cycle n is the clock cycle that begins at rising
edge n. When the write response of a record is accepted on m_axi at edge n,
the ring's ``COMP`` advances and the completion counts in cycle n + 1. An
s_axil read of ``PENDING`` or ``COMP`` accepted at edge n + 2 or later
includes it, and one accepted at edge n + 1 or earlier does not. The
comparison with ``COUNT`` and the start of the timer take the completion in
the same cycle n + 1.

You acknowledge by writing 1 to ``CPL``. A register write acts in the cycle
that begins at the edge where s_axil has taken both its address and its data,
or later while the response to the previous write is still waiting for
``s_axil_bready``. Its result shows in the next cycle, so an s_axil read
accepted at edge e + 2 or later returns it, where edge e took the write's
address and data, and a read accepted at edge e + 1 or earlier returns the
value before the write. A read issued after the write response has been
taken therefore always sees the write. The acknowledgement
clears ``CPL``, sets ``PENDING`` to zero and stops the ring's timer. A
completion that counts in the same cycle as the acknowledgement counts after
it, so ``PENDING`` becomes 1, the timer starts again and, with ``COUNT`` 0 or
1, ``CPL`` is set again. Completions keep adding to ``PENDING`` while ``CPL``
is set.

The ``COUNT`` and ``TIMEOUT`` of a ``COAL`` write take effect in the cycle
after the write acts. When ``PENDING`` is not below the new ``COUNT``,
``CPL`` is set in that cycle, so a read accepted at edge e + 3 or later
returns it, where cycle e is the one in which the write acts. A running timer
is compared with ``TIMEOUT`` in every cycle, so a ``TIMEOUT`` lowered below
the time already elapsed also sets ``CPL`` in that cycle, without waiting for
a tick. An abort changes nothing in the count except that its records are
completions like any other. Reset clears ``PENDING``, ``CPL`` and every
timer, and restarts the prescaler.

The timer of a ring sets ``CPL`` more than ``TIMEOUT`` and at most
``TIMEOUT`` + 1 ticks after ``PENDING`` rose from zero, so the interrupt
rises between ``TIMEOUT`` x (``COAL_TICK`` + 1) and (``TIMEOUT`` + 1) x
(``COAL_TICK`` + 1) + 2 cycles after the cycle in which the completion that
started it counted. When the count reaches ``COUNT``, ``irq`` rises at most 2
cycles after the cycle in which that completion counted. Because ``PENDING``
saturates at 4,096, a ``COUNT`` above 4,096 is never reached and only the
timeout sets ``CPL``.

Error log
~~~~~~~~~

The error log is a queue of 16 records. A record is pushed at most 2 cycles
after ``COMP`` advances for a completion record that carries BUS_ERROR,
DESC_ERROR or RANGE, or whose write got SLVERR or DECERR. Each completion
pushes at most one record, so when the record write of a failed job fails
too, the record names the failed record write. A record that carries ABORTED
is logged only when its write fails.

Pushing a record sets ``ERR`` in its ring's ``IRQ`` register, also when the
record is lost. A push into a full log is lost: ``OVERFLOW`` is set and the
lost count increases. ``ERR_INFO``, ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` show
the oldest record, and writing ``POP`` removes it (a pop of an empty log does
nothing). ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` read zero when the oldest
record has ``ADDR`` clear. A push and a pop in the same cycle both take
effect, and the pop acts on the log as it was before the push, so a full log
loses nothing then and an empty log keeps the pushed record. A record lost in
the cycle of a ``CLEAR`` counts after the clear, so ``OVERFLOW`` stays set and
the lost count becomes 1. Records of one ring are pushed in completion order.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
12:0     INDEX      descriptor index and wrap bit
18:16    RING       ring
23:20    STATUS     bits 3:0 of the job's completion status (for a failed
                    record write, the status the record carried)
25:24    RESP       AXI response of the failed transfer (2 SLVERR, 3 DECERR)
26       WRITE      the failed transfer was a write
27       CPL        the completion record write failed
28       ADDR       ``ERR_ADDR`` holds the start address of the failed burst
29       STATUS_HI  bit 4 of the status
31       VALID      the log is not empty
=======  =========  ==========================================================

For BUS_ERROR the record names the job's first transfer to fail, by the edge
at which m_axi took its SLVERR or DECERR read beat or write response, and a
write response comes before a read beat taken at the same edge. ``ERR_ADDR``
holds the start address of that burst (a result that crosses a 4 KB page is
written as two bursts). For DESC_ERROR the record names the descriptor read.
A RANGE record names no transfer, so when its record write succeeds its
``RESP``, ``WRITE``, ``CPL`` and ``ADDR`` are zero. Reset empties the log and
clears ``OVERFLOW`` and the lost count.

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
descriptor is accepted when its ring is granted the fetch. ``FETCH`` advances
at that point and thus counts every accepted descriptor, and the
descriptor's read follows on m_axi a few cycles after its acceptance, or
later while other reads hold the master. Every accepted descriptor completes
exactly once, and ``COMP`` advances when the write of its record has its
response.

A ring with ``LONG`` set fetches only while ``LONG_USED`` is below
``LONG_LIMIT``. Each descriptor fetched from a long ring counts in
``LONG_USED`` from its fetch until its job slot is freed after its
completion record, whatever ``LONG`` reads meanwhile. Lowering
``LONG_LIMIT`` below ``LONG_USED`` stops the fetches of long rings until
enough of their descriptors have completed.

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
2          key     key slot in bits 4:0 (build F; ignored in build V)
3          flags   bit 0 ``MOD_N``: raw field command works mod n; bit 1
                   ``Y_ODD``: decompression returns the odd root; bits 3:2
                   ``FORM``: curve form of a CTX_LOAD (0 W, 1 E, 2 M); bit 4
                   ``DERIVE``: ED_KEYGEN derives from the seed in the slot
4..11      len     byte lengths of operands 0 to 3, 16 bits each
12         h       cofactor of a CTX_LOAD of form E or M, 1 to 255
13..15     --      reserved, ignored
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

The EdDSA and XDH operations read and write little-endian strings instead,
of the lengths that `ED_VERIFY`_ and `EdDSA and XDH`_ give. The raw
commands keep big-endian strings on every form.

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

Build F adds three operations. They take the descriptor's key slot, and
their results are written like the others.

=====  ===========  ===================================  ======================
Code   Name         Operands                             Result
=====  ===========  ===================================  ======================
0x30   SIGN         0: digest; key slot: d               r, s
0x31   ECDH         0: Qx then Qy; key slot: d           x of d Q
0x32   KEYGEN       key slot: written with d             Qx, Qy of d G
=====  ===========  ===================================  ======================

Both builds also run RSA modular exponentiation, described in `Modular
exponentiation`_.

=====  ===========  ===================================  ======================
Code   Name         Operands                             Result
=====  ===========  ===================================  ======================
0x40   MODEXP       0: m; 1: b; 2: e                     b^e mod m
=====  ===========  ===================================  ======================

Both builds run ED_VERIFY, and build F adds four operations on the
Edwards and Montgomery forms. They are described in `Curve forms`_.

=====  ===========  ===================================  ======================
Code   Name         Operands                             Result
=====  ===========  ===================================  ======================
0x05   ED_VERIFY    0: A (32 bytes); 1: R then S (64     status OK or
                    bytes); 2: digest SHA-512(R, A, M)   SIG_INVALID
                    (64 bytes)
0x33   ED_SIGN      0: message M (0 to 65,535 bytes);    R then S (64 bytes)
                    key slot: seed and A
0x34   ED_KEYGEN    none; key slot: written with a new   A (32 bytes)
                    seed and A, or with ``DERIVE`` A
                    added to the seed in the slot
0x35   XDH          0: peer u; key slot: scalar          shared u
0x36   XDH_KEYGEN   none; key slot: written with a new   public u
                    scalar
=====  ===========  ===================================  ======================

Every other opcode completes with BAD_OPCODE, and so do SIGN, ECDH, KEYGEN,
ED_SIGN, ED_KEYGEN, XDH and XDH_KEYGEN in build V.

CTX_LOAD checks that p and n are odd, that p has 160 to 521 bits and n at
least 160 bits and at most one bit more than p, that a, b, Gx and Gy are below
p, that 4a^3 + 27b^2 is not zero mod p and that G is on the curve. It then
derives the Montgomery constants and a table of odd multiples of G. Any
failed check ends the load with CTX_PARAM. A nonzero byte above the low nine
words of p or n, or above p's word count in a, b, Gx or Gy (d, A, Gu or Gv
on the other forms), gives RANGE instead.

CTX_LOAD also records in the context whether the group order is certainly n.
It is when 2n > p + 1 + 2^(ceil(bitlen(p)/2) + 1), because the curve has at
most p + 1 + 2 sqrt(p) points (Hasse's bound) and n, the order of G, divides
their number. Every named curve in the supported range meets the bound. A
curve that does not, such as one of even order, is still accepted.

VERIFY follows ECDSA: r and s must fit the word count of n and lie in 1 to
n - 1 (otherwise SIG_INVALID), Q must have coordinates below p (otherwise
RANGE) and lie on the curve (otherwise NOT_ON_CURVE), and the signature is
valid when the x-coordinate of u1 G + u2 Q, reduced mod n, equals r. A point
at infinity is SIG_INVALID.

VERIFY, KEY_CHECK, DECOMPRESS and the point commands take any point on the
curve, whatever its order, so they give the same results on a curve of even
order as on one of prime order. Doubling a point with y = 0 gives the point at
infinity.

KEY_CHECK and PCHECK check the coordinate range and the curve equation. PADD,
PDBL, PMUL and PMUL2 make the same checks on every point operand, and their
scalars k, s and t must be below n (otherwise RANGE). FEXP takes any exponent
that fits the word count of m, and a zero exponent gives 1, also when a is 0.
FINV of zero gives RANGE. DECOMPRESS needs p = 3 mod 4 (otherwise CTX_PARAM)
and gives NOT_SQUARE when x is not the x-coordinate of a point. When the root
is zero, DECOMPRESS returns (x, 0) with OK whatever ``Y_ODD`` asks, because
zero is the only root. Point results at infinity give INFINITY.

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
14     KEY_INVALID       the key in the slot is zero or not below n of the
                         job's context, or its type or curve tag is not the
                         job's (build F)
15     SUBGROUP          ECDH peer point whose order does not divide n, on a
                         context whose group order is not certainly n (build
                         F)
16     MODULUS           MODEXP modulus m even or below 3
17     FORM              the operation is not defined on the form of the
                         job's context
18     MSG_CHANGED       the message of an ED_SIGN differed between its two
                         reads (build F)
=====  ================  =====================================================

Modular exponentiation
----------------------

MODEXP computes b^e mod m for a modulus m of up to 4,096 bits. Its three
operands are big-endian byte strings of any length, leading zero bytes
included, and the result is written as ``ceil(bitlen(m)/8)`` bytes at the
result address. MODEXP uses no curve context: its ``ctx`` field is ignored,
it never waits for or is rejected by the state of a context, and it changes
no reference count. Its ``key`` and ``flags`` fields are ignored too.

The engine keeps the low ``min(L, 512)`` bytes of an operand of L bytes, its
effective length. The checks run in this order, and each one ends the job
with its status and no result write:

1. A nonzero byte above the low 512 bytes of any operand gives RANGE.
2. An even m, or an m below 3 (0 and 1 included), gives MODULUS.
3. A b that is not below m gives RANGE.

An exponent of zero, including an empty one (L = 0), gives the result 1. The
exponent may be longer than m. The result is below m.

A MODEXP runs on the multiplier lane that it binds for its whole run, and a
lane holds two MODEXPs whose m has at most 1,024 bits or one longer one. A
MODEXP that finds no lane free waits in its job slot. Waiting and running
MODEXPs therefore hold job slots for a long time, so you should submit them on
long rings (``LONG`` in the ring's ``CTRL``), whose share of the 16 job slots
``LONG_LIMIT`` bounds. MODEXP runs on any ring, and a ring without ``LONG``
fetches it like any other descriptor.

In build F, MODEXP treats e as secret. With one job in flight, its cycle
count depends only on the word count ``ceil(bitlen(m)/64)`` of m and on the
effective length of e, never on the values of m, b and e. Only the bus timing
of the job's own transfers changes it otherwise. No bit of e reaches
``m_axi_wdata`` or a register that ``s_axil`` can read, and the registers of
the job's slot are overwritten with zeros before the slot is reused, as for
the jobs of `Secret data`_. Build V runs MODEXP on a variable-time path.

Curve forms
-----------

Every context has the form given by the ``FORM`` flags of its CTX_LOAD:

- W, short Weierstrass y^2 = x^3 + a x + b, as described above;
- E, twisted Edwards -x^2 + y^2 = 1 + d x^2 y^2 (a = -1), with neutral
  element (0, 1);
- M, Montgomery v^2 = u^3 + A u^2 + u.

Every form takes any prime p of 160 to 521 bits. The group that G generates
has order n, and for E and M the curve has h n points, h being the cofactor
in byte 12 of the descriptor. A ``FORM`` value of 3 gives CTX_PARAM.

CTX_LOAD of E and M
~~~~~~~~~~~~~~~~~~~

=====  ==========================================  ===========================
Form   Operands                                    Cofactor
=====  ==========================================  ===========================
W      0: p; 1: a then b; 2: Gx then Gy; 3: n      ignored
E      0: p; 1: d; 2: Gx then Gy; 3: n             h, 1 to 255
M      0: p; 1: A; 2: Gu then Gv; 3: n             h, 1 to 255
=====  ==========================================  ===========================

The checks on p and n are those of every form: both odd, p of 160 to 521
bits, n of at least 160 bits and at most one bit more than p. Every value
must be below p, and h must not be zero. E also needs:

- p = 1 mod 4, so that a = -1 is a square;
- d not 0, not -1 and not a square mod p, so that the addition formula is
  complete;
- G on the curve, and n G equal to the neutral element (0, 1).

M also needs:

- A^2 not equal to 4 mod p;
- G on the curve, and n G equal to the point at infinity;
- (p + 1 - h n)^2 at most 4 p and n^2 above 16 p, so that h n is
  certainly the number of points of the curve and 2 p + 2 - h n that of its
  quadratic twist. With h at most 255 and p of at least 160 bits, the
  first of these implies the second.

Any failed check ends the load with CTX_PARAM, or with RANGE where
`Operations`_ says, and leaves the context INVALID. CTX_LOAD does not count
points, so the h of an E context is taken as given. It enters only the curve
tag. An E context keeps a table of odd multiples of G as a W context does. An
E context whose p has 255 bits and p = 5 mod 8 is an EdDSA context, on which
the EdDSA operations run.

Operations by form
~~~~~~~~~~~~~~~~~~

A job whose operation is not defined on the form of its context completes
with FORM and writes no result. A job on a context that is not VALID
completes with CTX_INVALID instead.

======================================  ======================================
Operations                              Forms
======================================  ======================================
CTX_LOAD, FADD to FEXP                  W, E, M
VERIFY, KEY_CHECK, DECOMPRESS, SIGN,    W
ECDH, KEYGEN
PADD, PDBL, PCHECK, PMUL2               W, E
PMUL                                    W, E, M
ED_VERIFY, ED_SIGN, ED_KEYGEN           EdDSA contexts (E)
XDH, XDH_KEYGEN                         M
MODEXP                                  any, the context is not used
======================================  ======================================

Raw commands on E and M
~~~~~~~~~~~~~~~~~~~~~~~

On an E context PADD, PDBL, PCHECK, PMUL and PMUL2 take and return affine
points as big-endian x then y, with the same range checks as on W and the
Edwards curve equation in place of the Weierstrass one. The neutral element
(0, 1) is an ordinary point, so these commands never complete with
INFINITY.

On an M context PMUL takes one big-endian field element u as operand 0,
below p (otherwise RANGE), and a scalar k of at most bitlen(p) bits as
operand 1 (otherwise RANGE). It returns the u-coordinate of k (u, v) as one
field element, computed by the x-only Montgomery ladder, so u need not lie
on the curve. A result at the point at infinity is returned as u = 0 with
OK, as RFC 7748 does. Raw commands on E and M are public and run on the
variable-time path in both builds.

ED_VERIFY
~~~~~~~~~

ED_VERIFY checks an Ed25519 signature (RFC 8032 section 5.1.7) with the
host's digest, and returns the verdict of OpenSSL's Ed25519 verification for
every input. L is n of the context and B is G. The host computes the digest
over the bytes of R, A and M as it sends them, so a non-canonical A is
hashed as given, as OpenSSL does.

1. Operands of other lengths than 32, 64 and 64 bytes give RANGE.
2. S, the last 32 bytes of operand 1 read as a little-endian integer, not
   below L gives SIG_INVALID.
3. A is decoded as RFC 8032 section 5.1.3 says, with the square root
   x = (u / v)^((p + 3) / 8) and the sqrt(-1) = 2^((p - 1) / 4) that
   CTX_LOAD stores for the context. An A whose x does not
   exist gives NOT_ON_CURVE.
4. k is the 64-byte digest read as a little-endian integer of 512 bits,
   reduced mod L.
5. The signature is valid when the encoding of [S]B - [k]A equals the first
   32 bytes of operand 1. An R that encodes no point, such as one whose y
   is not below p or whose x is 0 with the sign bit set, thus gives
   SIG_INVALID.

OpenSSL departs from the text of RFC 8032 in the decoding of A, and
ED_VERIFY follows OpenSSL. A y not below p is reduced mod p rather than
rejected, and x = 0 with the sign bit set decodes as x = 0 rather than
failing. The check has no cofactor, so small-order components of A and R
count as they do in OpenSSL.

Contexts
--------

The engine holds 16 curve contexts. Each is INVALID, LOADING or VALID and is
referenced by every running job that names it. A CTX_LOAD that starts sets
its context LOADING; it ends VALID on success and INVALID with any other
status, including a kill by a bus error or an abort. A rejected CTX_LOAD
changes nothing, and neither does one that an abort completes before it
starts.

Concurrency and ordering
------------------------

The engine defines the outcome wherever two requests meet:

- Jobs of one ring start in ring order, and their records are written in ring
  order. Records of different rings are written in any order.
- A CTX_LOAD starts only after every older descriptor of its ring has
  completed (its record's write has its response), and no younger descriptor
  of its ring starts before the load has completed. Younger descriptors may
  be fetched meanwhile.
- Across rings there is no ordering. A job that starts while its context is
  LOADING or INVALID completes with CTX_INVALID. A CTX_LOAD on a context that
  a job of any ring references completes with CTX_BUSY.
- A ``CTX_INVAL`` write and a job start that meet on one context in the same
  cycle: the start wins and the invalidate is refused.
- MODEXP jobs that wait for a lane are served in the order in which they
  started waiting, whatever their rings.
- A job's results are written before its completion record. The order of
  result writes of different jobs to overlapping memory is free.
- A write to ``PROD`` is seen by the fetch logic in the next cycle; a
  descriptor that software writes after its ``PROD`` write may be fetched
  stale.
- An s_axil read accepted at the edge that takes a write's address and data,
  or at the next edge, returns the value before the write. A write may be
  taken while the response to the previous write waits for
  ``s_axil_bready``, and no third one until that response is taken.
- An error-log push and a ``POP`` in the same cycle, and a completion and a
  ``CPL`` acknowledgement in the same cycle, are ordered as `Error log`_ and
  `Interrupt coalescing`_ say.
- Build F: a ``ZEROIZE`` write in the same cycle as the last word of an
  ``s_key`` message discards the message. A job that reads a slot while an
  ``s_key`` message or a KEYGEN writes it gets the whole old key or the whole
  new key, and which one is free. When two writes to one slot meet, the one
  that finishes last is kept.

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
cycle after ``rst_n`` rises is accepted. Reset empties the error log. In build F
it also empties the entropy queue and erases the key store (see
`Zeroize`_).

Build F
-------

Signing, key agreement and key generation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SIGN follows ECDSA with the private key d of the descriptor's key slot. The
digest is truncated and reduced as for VERIFY to give e. The nonce k is
drawn from the entropy input, uniform in 1 to n - 1, and the engine computes
r = x(k G) mod n and s = k^-1 (e + r d) mod n. When r or s is zero it draws
a new nonce. r and s are written as two scalars of ``ceil(bitlen(n)/8)``
bytes each.

ECDH checks the peer key Q as KEY_CHECK does (RANGE, NOT_ON_CURVE), computes
d Q with the key of the slot and writes the x-coordinate of the result as a
field element. A result at infinity completes with INFINITY and writes
nothing.

KEYGEN draws d uniform in 1 to n - 1 from the entropy input, stores it into
the descriptor's key slot and writes Q = d G as Qx then Qy. The private key
never leaves the engine. The key slot is written before Q, so a KEYGEN that
completes with OK has its key stored.

SIGN and KEYGEN work on every context that CTX_LOAD accepts, because G has
order n. ECDH blinds the key by a multiple of n, which leaves d Q unchanged
only when n Q is the point at infinity. On a context whose group order is
certainly n (see `Operations`_) that holds for every point on the curve. On
any other context ECDH first computes n Q on the variable-time path, since Q
is public. When n Q is not the point at infinity the job completes with
SUBGROUP, reads no key slot and draws no entropy; otherwise it goes on as on
any context. A peer point of order n on such a curve gives the same result as
on a curve of prime order.

A job whose key slot is empty completes with KEY_EMPTY, and one whose key is
zero or not below n of its context completes with KEY_INVALID. Neither writes
a result. A key is judged by its value, so it may have zero words above n's
word count.

Sign, ECDH and key generation take a number of cycles that does not depend on
the private key, the nonce or any value drawn from the entropy input, when
one job is in flight. Only the redraws that a zero k, d, Z, r or s causes,
the wait for entropy words and the bus timing of the job's own transfers
(the latency and order of the read data and write responses) change the
count. The jobs that ran before it, on any ring and context, do not change
it either. On a context whose group order is not certainly n, ECDH's check
of n Q adds cycles that depend on Q alone. The engine blinds each secret scalar by a random multiple of n and
starts each scalar multiplication from a random projective Z.

The raw k P and s P + t Q commands take their scalars from the descriptor,
which software can read anyway, so they run on the same variable-time path as
in build V.

EdDSA and XDH
~~~~~~~~~~~~~

These operations use RFC 8032's and RFC 7748's little-endian byte strings
for every operand and result, and their key slots hold keys of their own
types (see `Key store`_).

ED_SIGN signs M with Ed25519 (RFC 8032 section 5.1.6) on an EdDSA context,
with the seed and the public key A of its key slot. The engine computes h =
SHA-512(seed), a = h[0:32] with its low 3 bits and bit 255 cleared and bit
254 set, r = SHA-512(h[32:64], M) mod L, R = [r]B, k = SHA-512(R, A, M) mod L
and S = (r + k a) mod L, and writes R then S. It reads M twice, once for r
and once for k. When M differs between the two reads, the job completes with
MSG_CHANGED and writes nothing. The engine compares the two reads by a
polynomial hash over GF(2^128) under a key that it draws from the entropy
input and never writes out.

ED_KEYGEN draws a new 32-byte seed, or with ``DERIVE`` takes the seed
already in the slot, computes A = [a]B as ED_SIGN does, stores the seed and
A in the slot and writes A. The slot is written before A, so an ED_KEYGEN
that completes with OK has its key stored. A seed loaded through ``s_key``
has no A, and ED_SIGN on it completes with KEY_INVALID until an ED_KEYGEN
with ``DERIVE`` has run on it.

XDH computes RFC 7748's function X on the M context. The peer u must be
exactly ``ceil(bitlen(p)/8)`` bytes long (otherwise RANGE). Its bits at and
above bitlen(p) are cleared, and a u not below p is reduced mod p. The
scalar of the slot is clamped: its low c bits are cleared, where 2^c is the
largest power of two that divides h, its bits at and above bitlen(p) are
cleared, and bit bitlen(p) - 1 is set. The shared u is written as
``ceil(bitlen(p)/8)`` bytes. A shared u of zero completes with INFINITY and
writes nothing. On curve25519 (h = 8) this is X25519 and on curve448 (h =
4) X448.

XDH_KEYGEN draws ``ceil(bitlen(p)/64)`` words as the new scalar, clears its
bits at and above bitlen(p), stores it in the slot and writes X(scalar, Gu),
the public u. It stores the slot before it writes u.

These four operations run in constant time as SIGN does. With one job in
flight, the cycle count depends only on the context, the length of M and,
for XDH, whether u lies on the curve or on its twist, besides the waits for
entropy and the bus timing. The engine blinds the Edwards scalars r and a by
a random multiple of n, and the clamped XDH scalar by a random multiple of h
n when u^3 + A u^2 + u is a square or zero and of 2 p + 2 - h n otherwise.
Every scalar multiplication starts from a random projective Z.

Curve tags
~~~~~~~~~~

A key is bound to its curve. In build F, CTX_LOAD computes a 128-bit curve
tag for the context as the first 16 bytes of SHA-512 over seven 72-byte
little-endian integers: F, p, c1, c2, Gx, Gy and n. F is the form code plus
256 h (h is 0 for W). For W, c1 and c2 are a and b. For E, c1 is d and for
M it is A, and c2 is 0. For M, Gx and Gy are Gu and Gv. Tag bit 8 j + i is
bit i of digest byte j.

Every key slot holds a type and a curve tag beside its key. A job whose
slot holds another type than the operation needs, or whose tag differs
from that of the job's context, completes with KEY_INVALID and writes no
result. SIGN, ECDH and KEYGEN need type EC, ED_SIGN and ED_KEYGEN with
``DERIVE`` need type EdDSA, and XDH needs type XDH. KEYGEN, ED_KEYGEN and
XDH_KEYGEN write their own type and the tag of their context.

Contexts whose n is not prime
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SIGN, ECDH and KEYGEN are defined for contexts whose n is prime, as on every
named curve. CTX_LOAD cannot test n for primality, so it also accepts a
context whose n is an odd composite number that passes its checks. The rules
below assume that G has order n, which CTX_LOAD cannot check either. You
should not use such a context for keys, because SIGN then writes values that
are no signature.

On a context whose n is not prime, the keyed commands behave as follows.

- Every job completes exactly once. Its checks, such as KEY_INVALID,
  NOT_ON_CURVE and INFINITY, apply as on any other context, and a job that
  passes them completes with OK. It writes its result only with OK, in the
  fields and lengths of `Operands and results`_.
- SIGN computes r and s by the formulas above with k^(n - 2) mod n in place of
  k^-1. It writes r = x(k G) mod n and s = k^(n - 2) (e + r d) mod n, both in
  1 to n - 1. A nonce that shares a factor with n is used as drawn, like any
  other nonce.
- VERIFY of such an r and s returns the answer of OpenSSL's
  ``ECDSA_do_verify``, which also inverts s as s^(n - 2) mod n.
- ECDH writes x(d Q), and KEYGEN stores d and writes Q = d G, as on any
  context. A key below n can share a factor with n, and d Q is then the point
  at infinity for some peer points of the curve, so ECDH completes with
  INFINITY for them.
- No private key bit reaches ``m_axi_wdata`` or a register that ``s_axil`` can
  read, as `Secret data`_ requires.

Key store
~~~~~~~~~

The key store holds 32 private keys of up to 576 bits, each with a valid
bit, a type (0 EC scalar, 1 EdDSA seed, 2 XDH scalar) and a curve tag. An
EdDSA slot holds the 32-byte seed and, after an ED_KEYGEN, its public key
A. A key is written only by a message on ``s_key`` or by KEYGEN, and it is
read only by the jobs that name its slot. No register, result or completion
record shows a key bit. ``KEY_VALID`` shows the valid bits.

A message on ``s_key`` is a header word, the two words of the key's curve
tag (bits 63:0 first), and the key words, least significant word first,
with ``s_key_last`` set on the last key word only. The words of an EdDSA
seed hold its bytes in order, byte 0 in bits 7:0 of the first word. An
EdDSA seed is loaded without A.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
7:0      SLOT       key slot, 0 to 31
11:8     WORDS      key words that follow the tag, 1 to 9, and 4 for an
                    EdDSA seed
13:12    TYPE       key type, 0 to 2
63:14    --         must be zero
=======  =========  ==========================================================

The engine buffers the message and writes the slot and sets its valid bit
after the last word. The old key of the slot stays valid until then. A
message is malformed when SLOT is above 31, WORDS is 0 or above 9, a
reserved header bit is set, ``s_key_last`` comes with the header or before
the last key word, or does not come with it. A malformed message is dropped
whole: its buffered words are cleared, the words up to the next
``s_key_last`` are consumed, the slot keeps its old contents, and
``KEY_STATUS`` records it with the lowest of these reasons that applies.

=====  ======================================================================
Code   Reason
=====  ======================================================================
1      SLOT above 31
2      WORDS 0 or above 9, or not 4 for an EdDSA seed
3      a reserved header bit set, or TYPE 3
4      ``s_key_last`` before the last key word
5      ``s_key_last`` missing on the last key word
=====  ======================================================================

After reason 5 the words up to the next ``s_key_last`` are consumed as part
of the dropped message.

Zeroize
~~~~~~~

Writing ``ZEROIZE`` clears every valid bit in the cycle of the write and
starts a walker that overwrites every slot. ``BUSY`` is set while the walker
runs. ``s_key`` is not ready, and KEYGEN waits before it stores its key, until
the walker has finished, so a key written wholly after the command is kept
and one written before it is erased. An ``s_key`` message that is in
progress when the command arrives is discarded as a malformed one is, without
a ``KEY_STATUS`` record. A KEYGEN whose store was in progress completes with
KEY_EMPTY and writes no result. A job that reads a slot after the command
sees it empty.

Reset does what ``ZEROIZE`` does: the valid bits clear and the walker runs
from the first cycle after reset, so ``s_key`` stays not ready until it has
finished (at most 200 cycles).

Entropy
~~~~~~~

Words from ``s_rng`` pass through a four-word queue. A job that needs entropy
takes whole words in arrival order and waits while the queue is empty. A job
that waits keeps its job slot, so waiting jobs can hold all 16 slots and stop
the fetches of every ring. You should give the rings of keyed jobs in-flight
limits that leave slots for the others.

A value uniform in 1 to m - 1 takes ``ceil((bitlen(m) + 64) / 64)`` words,
the first word least significant, keeps their low bitlen(m) + 64 bits and
reduces them mod m. A zero k, d or Z is drawn again at once from new words,
before the next value. A blinding factor lambda is one word. SIGN draws k mod
n, lambda and Z mod p, in that order, and a zero r or s makes it draw k,
lambda and Z again. ECDH draws lambda and Z. KEYGEN draws d mod n, lambda and
Z. ED_SIGN draws the two words of its message hash key, then lambda and Z.
ED_KEYGEN draws the four seed words (without ``DERIVE``), then lambda and Z.
XDH draws lambda and Z, and XDH_KEYGEN its scalar words, then lambda and Z.
``s_rng_ready`` is low while ``rst_n`` is low.

A SIGN or ECDH that fails with KEY_EMPTY, KEY_INVALID, RANGE, NOT_ON_CURVE
or SUBGROUP takes no entropy word. How many words any other job takes before
it fails is free. A job that fails while it waits for entropy ends without
taking another entropy word and completes with its status. It fails by an
abort of its ring or by a failing status of another of its operations, such
as BUS_ERROR from an operand read. So such a job completes even while
``s_rng`` delivers nothing.

Secret data
~~~~~~~~~~~

Every job that reads a key slot or draws entropy has the registers of its
job slot overwritten with zeros before the slot is reused, also when the job
is killed by an abort or a bus error. SIGN, ECDH and KEYGEN write only their
results (r and s, the shared x, Q), and ED_SIGN, ED_KEYGEN, XDH and
XDH_KEYGEN only theirs (R and S, A, the shared u, the public u), so no bit
of a private key, seed, expanded key a, prefix, nonce r or XDH scalar
reaches ``m_axi_wdata`` or a register that ``s_axil`` can read. The SHA-512
unit clears its state after every hash, and none of it can be read.
