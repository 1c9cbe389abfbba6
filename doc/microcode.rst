Microcode
=========

Every job runs a microprogram from the sequencer's ROM. You write the programs
in ``rtl/ucode/*.uc``, and ``tools/isk_ucasm.py`` assembles them into the two
generated files that the sequencer instantiates, ``rtl/isk_ucode_rom.v`` and
``rtl/isk_ucode_entry.v``. Both are committed, and neither may be edited by
hand. The micro-op word and the meaning of each operation are in the
micro-architecture guide, and all codes come from ``rtl/isk_defs.vh``, which
the assembler reads.

Building and checking
---------------------

=========================  ====================================================
Command                    Effect
=========================  ====================================================
``make ucode``             assembles the sources into ``rtl/``
``make test-ucode``        assembles into ``build/ucode``, fails when the
                           committed files differ from the fresh ones, and
                           runs the program checks on the instruction-level
                           simulator
``make test-ucode-quick``  the same with fewer digests and cases per curve
=========================  ====================================================

``UCODE_BUILD`` moves the build folder, and ``UCODE_FLAGS`` passes options to
``dv/unit/ucode/test_ucode.py``: ``--quick``, ``--curves secp256k1,secp160r1``
to check some curves only, ``--jobs N`` for the number of worker processes and
``--seed N``. The checker prints a line per curve as each group of checks
(context load, verification, field commands, point commands) ends, and ends
with ``N passed, N failed``.

The assembler formats its output with ``verible-verilog-format`` and fails
when the tool is missing. ``--listing FILE`` writes one line per ROM word with
its address, encoding, text and source line.

``tools/isk_ucsim.py`` executes the ROM words of the generated files one at a
time with Python integers. It models LOAD, STORE, CLD, CST, PRE and SCAL as
the micro-architecture guide describes them, and it stops with an error when a
program breaks a rule of the machine: a modular operand that is not fully
reduced, a register read over more beats than its writer wrote, a modulus
used before its MODCHK, a return stack deeper than four, or a CLD of a field
never stored. The checks in ``dv/unit/ucode/test_ucode.py`` take curve
parameters from ``openssl ecparam`` at run time and compare every result with
plain Python arithmetic and a Python ECDSA signer.

Source syntax
-------------

A line holds at most one label and one micro-op. ``#`` starts a comment.
Files are assembled in name order, so ``10_point.uc`` comes first.

====================================  ========================================
Form                                  Meaning
====================================  ========================================
``name:``                             label
``.reg t0 = r6``                      register alias, valid from this line on
``.entry VERIFY, verify [, full]``    entry point of an opcode; ``full``
                                      marks an opcode that only build F
                                      accepts
``.macro name a, b`` ... ``.endm``    macro; ``{a}`` is replaced by the
                                      argument and ``{@}`` by a number unique
                                      to each expansion
``.if expr`` ``.else`` ``.endif``     conditional lines inside a macro body,
                                      evaluated after substitution
``.weave`` ... ``.with`` ...          merges two blocks of straight-line
``.endweave``                         micro-ops, see below
====================================  ========================================

``.weave`` takes two blocks that contain no labels and no control micro-ops,
after macro expansion. The assembler spreads the MMULs of both blocks evenly
over the merged sequence, and every other micro-op keeps its place before the
next MMUL of its own block. Each block keeps its own order. The blocks must not
write a register that the other reads or writes, because the merge does not
check it.

A mnemonic takes ``.p`` or ``.n`` to select the modulus. Without a suffix it
selects p. Register operands come first, then ``key=value`` immediates. The
first source may be written ``base+idx0`` or ``base+idx1`` for the index modes.

=====================================  ========================================
Micro-op                               Example
=====================================  ========================================
MADD, MSUB, ADD, SUB, MMUL             ``mmul.p t0, ax, ax``
MHALF, SHR, COPY, MNEG                 ``copy.p bx, r16+idx1``
MSML                                   ``msml.p t3, t3, k=8``
CMP, CMPM                              ``cmp.p t0, t1``, ``cmpm.p qx``
SEL                                    ``sel.p t0, t1, t2, pick=a``
SETI                                   ``seti.n r7, value=2``
LOAD                                   ``load.p qx, opnd=0, part=hi,
                                       kind=elem`` (part whole, hi, lo; kind
                                       elem, digest, raw, sig)
STORE                                  ``store.p ax, elem=1``
CLD, CST                               ``cld.p bx, field=TAB_X+idx0``,
                                       ``cst.n r29, field=R2_N``
PRE                                    ``modchk.p r22, r20``, ``aclass r24``
SCAL                                   ``digest.n e, r8``, ``range.n r11``,
                                       ``wnaf.n e, stream=0, win=6``,
                                       ``fixed.n r5, stream=0, win=4``,
                                       ``nextd stream=1``
BR, BRX                                ``br !zero, label``,
                                       ``brx aclass_m3, label``
JMP, CALL, RET, END, NOP, SYNC         ``call dbl_m3``
LDCNT, LOOP                            ``ldcnt c0, nw.p``, ``ldcnt c1, 12``,
                                       ``loop c0, label``
FAIL, SETF                             ``fail SIG_INVALID``, ``setf inf=1``
=====================================  ========================================

Field names are the ``ISK_CF_`` names, plus ``TAB_X`` (32) and ``TAB_Y``
(33). A field may add a number (``TAB_X+6`` is the x of 7G). Flag names for
BR and SETF are the ``ISK_FLAG_`` names in lower case, and BRX conditions are
the ``ISK_XCOND_`` names in lower case. A ``!`` before a condition inverts it.

Programs
--------

==========  ================  ==================================================
Opcode      Entry             Program
==========  ================  ==================================================
CTX_LOAD    ctx_load          checks, R^2 for both moduli, constants, table
VERIFY      verify            ECDSA verification
KEY_CHECK   point_check       range and curve check of a public key
DECOMPRESS  decompress        square root by exponent (p + 1) / 4
FADD..FEXP  fadd..fexp        raw field commands, mod n when MOD_N is set
PADD        point_add         affine sum, INFINITY when the sum is at infinity
PDBL        point_double      affine double, INFINITY when y = 0
PCHECK      point_check       same program as KEY_CHECK
PMUL        point_multiply    k P by width-4 wNAF
PMUL2       point_multiply2   s P + t Q, as two ladders and one addition
==========  ================  ==================================================

The build-F opcodes have no programs and no entries, so the sequencer rejects
them as BAD_OPCODE.

Register use
~~~~~~~~~~~~

The point routines share one register map. The accumulator is (r0, r1, r2) in
Jacobian Montgomery form, the second operand is (r3, r4, r5), and r6 to r13
are scratch. The exponent routines use r14 as the accumulator and r15 as the
base. The wNAF table of the variable point holds X in r16..r19, Y in
r20..r23 and Z in r24..r27, so ``r16+idx1`` selects X of (2 idx + 1) Q.
r28..r30 hold 2Q while the table is built.

Routines
~~~~~~~~

============  ================================================================
Routine       Effect
============  ================================================================
dbl_CLASS     doubles the accumulator in place; the a = 0 form takes 2M + 5S,
              a = -3 takes 3M + 5S and the generic form takes 10 products
madd_CLASS    adds the affine operand (r3, r4); P = Q continues as a doubling
              and P = -Q sets INF
jadd_CLASS    adds the Jacobian operand (r3, r4, r5) with the same cases
qtab_CLASS    builds Q, 3Q, 5Q, 7Q from affine (r3, r4)
ladder_CLASS  runs the digits of stream 0 against the G table and of stream 1
              against the Q table, starting from INF
exp_p/exp_n   square and multiply over the digits of stream 0
inv_p/inv_n   Fermat inversion of r15 into r14 with one-bit windows
to_affine     converts the accumulator to plain affine, or fails INFINITY
on_curve      checks Montgomery (r3, r4) against the curve, or fails
              NOT_ON_CURVE; the term a x is left out when a = 0
dbl_raw       doubles the accumulator, which may be at infinity
madd_raw      adds the affine operand (r3, r4) to an accumulator that may be
              at infinity
jadd_raw      adds the Jacobian operand (r3, r4, r5), either of them possibly
              at infinity
qtab_raw      builds Q, 3Q, 5Q, 7Q, any of them possibly at infinity
ladder_raw    runs the digits as ``ladder_CLASS`` with the routines above
============  ================================================================

CLASS is ``zero``, ``m3`` or ``gen``, and the ``_any`` forms pick one by the
context's a-class. The bodies are also macros without label and return
(``dbl_ops``, ``madd_head`` and ``madd_sum``, ``jadd_head`` and ``jadd_sum``,
``curve_ops``), so VERIFY can weave them into other code.

Point commands
~~~~~~~~~~~~~~

Every point operand of PADD, PDBL, PCHECK, PMUL and PMUL2 goes through the
same steps: both coordinates must be below p (RANGE), and ``on_curve`` checks
the converted point (NOT_ON_CURVE). The scalars k, s and t are loaded as
elements mod n and compared with n by CMPM, so a scalar of n or more is RANGE.
PMUL2 loads Q a second time for its second ladder and does not check it
again.

PADD, PDBL, PMUL and PMUL2 run the ``_raw`` routines, so they take points of
any order. A point of order two, such as (x0, 0) on a curve whose order is
even, gives the correct sum, or INFINITY when the result is the point at
infinity. In these routines the accumulator is at infinity exactly when INF is
set, and its Z is then zero. After each doubling or addition,
``point_raw_settle`` sets INF when Z is zero (a doubling of a point with y = 0,
or P = Q in an addition of such a point) and clears Z when INF is set (P = -Q).
An addition to an accumulator at infinity loads the operand, and a Jacobian
operand with zero Z, which is how ``qtab_raw`` stores a multiple at infinity,
leaves the accumulator unchanged. The ``_raw`` routines pick the a-class form
at every call. That costs a few control micro-ops per point operation, so
VERIFY and CTX_LOAD keep the routines without these checks.

CTX_LOAD
~~~~~~~~

The program loads p and n raw and runs MODCHK on p, then a SYNC, because the
MODCHK of n and every micro-op with msel p need p's modulus table entry. A
second SYNC follows the MODCHK of n. a, b and G must be below p (CTX_PARAM).
R^2 is R mod m doubled ``nw`` times and then squared six times in Montgomery
form. P_MINUS_N is p - n only when p > n. The program compares the word counts
of p and n with the two loop counters before it subtracts, because a plain
subtraction over p's words would truncate an n that has one word more.

The table is built four points at a time. Each batch starts from the previous
batch's last point plus 2G, adds 2G three times by mixed additions, inverts the
product of the four Z by one Fermat inversion, and leaves the affine points in
r16..r23 for eight CSTs. A SYNC separates the CSTs of the constants from the
CLDs that read them back, because the scoreboard does not track the context
store.

VERIFY
~~~~~~

The program checks r and s with SCAL RANGE and the coordinates of Q with CMPM,
recodes n - 2 in fixed 3-bit windows and branches by a-class into one of three
copies of the next part.

The inversion of s is one chain of dependent products, so on its own it keeps
only one multiplication of the job in flight. The first part therefore weaves
two independent chains with ``.weave``. The first chain builds s^0 (one) to
s^7 in r24..r31 in Montgomery form and runs the first thirteen windows of the
inversion in r14, with a NEXTD and four products per window and no branch:
thirteen windows are 39 bits, fewer than the windows of the smallest n, and a
zero digit multiplies by s^0. The second chain converts Q, computes the curve
equation into r15, and builds Q, 3Q, 5Q and 7Q for the ladder by a doubling, a
mixed addition and two Jacobian additions without the P = Q tests, which
cannot hit for a point of prime order. It leaves Q and 3Q in r16, r20, r17,
r21, r23, 5Q in r18, r22, r19 and 7Q in (r0, r1, r2). The curve check of a = 0
curves has no a x term.

After the woven part, r15 decides NOT_ON_CURVE, and a loop runs the remaining
windows, skipping the product of a zero digit. The program then loads r and the
digest again, reduces the digest, and forms u1 = e w and u2 = r w with one
product each: w is in Montgomery form, so the products are plain, ready for
recoding. Five COPYs and a CLD move the Q table into r16..r27, and the ladder
runs once over both streams.

For the final check, r is loaded again with msel p. An r wider than p's words
is then killed with SIG_INVALID by the LOAD, which is correct because such an
r can only occur when n > p and r > p. A CMPM then rejects any r not below p.
The second compare with (r + n) Z^2 runs only when r < P_MINUS_N by a plain
subtraction, so r + n < p.

Multiplications
~~~~~~~~~~~~~~~

The simulator counts the micro-ops of each program. ``make test-ucode`` prints
the counts of the last valid verification per curve, which has an 80-byte
digest. It gave these counts.

==========  =====  =====  ===  =======
Curve       MMUL   ALU    AUX  Control
==========  =====  =====  ===  =======
secp256k1   3,411  3,768  700  2,263
P-256       3,619  3,987  696  2,242
==========  =====  =====  ===  =======

The counts vary by a few percent with the density of the wNAF digits. The
inversion of s takes about 340 products for a 256-bit n: 7 for the table, 4
per woven window and 3 plus a product per nonzero digit in the loop. The
3-bit windows cost about 15 products more per verification than 4-bit windows
would, because a 4-bit table does not leave registers for the Q table. The
simulator counts micro-ops but does not model issue timing, so the gain from
the woven part is not measured here.

Limits
------

The routines of VERIFY and CTX_LOAD assume that n is prime and that no point
of small order occurs. There, a doubling of a point with y = 0 gives Z = 0
without setting INF, which only ``to_affine`` catches. The CTX_LOAD table
build assumes that no sum in the
batch meets P = -Q, which holds for a prime n above 32, and the Q table of
VERIFY makes the same assumption for 2Q, 3Q and 5Q. FEXP loads e with kind
elem, so it takes any e that fits ``nw`` words of m, and a wider e is RANGE.
