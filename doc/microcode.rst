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
to check some curves only with the build-V programs, ``--curves-f`` to do the
same for SIGN, ECDH and KEYGEN, ``--no-modexp`` to leave out MODEXP, ``--jobs
N`` for the number of worker processes and ``--seed N``. ``--curves=
--curves-f=`` runs the MODEXP checks alone, which takes a few seconds. The checker prints a line per curve as each group
of checks (context load, verification, field commands, point commands, and
for build F each program and the constant-time check) ends. When a curve's
checks are done it prints their totals and then one line per check,
``PASS <name>`` or ``FAIL <name> <detail>``, for example
``PASS VERIFY secp256k1 r = x + 2^bits - n``, and it ends with
``N passed, N failed``.

The build-V programs are checked on secp256k1, P-256, secp160r1, P-384,
P-521, brainpoolP256r1 and secp224r1. SIGN, ECDH and KEYGEN are checked on
secp256k1, P-256, P-384, P-521, brainpoolP256r1, brainpoolP384r1,
brainpoolP512r1 and secp160r1, and ``--quick`` keeps secp256k1, P-256,
brainpoolP256r1 and secp160r1, one curve of each a-class and one n whose
length is not a whole number of bytes. With P-256 and brainpoolP256r1, SIGN is
also run on a curve of even order over the same prime with p > 2n (n of 228
and of 164 bits), where OpenSSL verifies every signature and the trace check
below compares several nonces.

The assembler formats its output with ``verible-verilog-format`` and fails
when the tool is missing. ``--listing FILE`` writes one line per ROM word with
its address, encoding, text and source line.

``tools/isk_ucsim.py`` executes the ROM words of the generated files one at a
time with Python integers. It models LOAD, STORE, CLD, CST, PRE, SCAL, KLD,
KST, RND, the long micro-ops and the SEL condition sources as the
micro-architecture guide describes them, and it stops with an error when a program breaks a rule of
the machine: a modular operand that is not fully reduced, a register read over
more beats than its writer wrote, a modulus used before its MODCHK, a return
stack deeper than four, a CLD of a field never stored, an entropy stream
that runs dry, a long micro-op before LBIND or on a value outside the region,
or a long product whose operand is not below m. The checks in ``dv/unit/ucode/test_ucode.py`` take curve
parameters from ``openssl ecparam`` at run time and compare every result with
plain Python arithmetic and a Python ECDSA signer and verifier.

The simulator runs the build-F opcodes only when it is built with
``full=True``, as the sequencer of build F does. The checker hands each job a
key store (a dictionary of slot to key, which KST changes) and a list of
64-bit entropy words. The simulator takes the words in order. RND takes
``ceil((bitlen(m) + 64) / 64)`` words, least significant first, keeps the low
bitlen(m) + 64 bits, reduces them mod m and draws again on zero. BLIND takes
one word as lambda, forms k' = k + lambda n, adds n when k' is even, and
recodes k' into D regular digits: each of the D - 1 low digits is
(k' mod 2^(w+1)) - 2^w, after which k' becomes (k' - digit) / 2^w, and the top
digit is what is left. The checker computes the nonce, the key of KEYGEN and
lambda from the same words on its own.

Source syntax
-------------

A line holds at most one label and one micro-op. ``#`` starts a comment.
Files are assembled in name order, so ``10_point.uc`` comes first.

====================================  ========================================
Form                                  Meaning
====================================  ========================================
``name:``                             label
``.reg t0 = r6``                      alias of a register or a store value
                                      (``.reg table = v3``), valid from this
                                      line on
``.entry SIGN, sign [, full]``        entry point of an opcode; ``full``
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
SEL                                    ``sel.p t0, t1, t2, pick=a``,
                                       ``sel.p x2, r16, x2, idx0=3``,
                                       ``sel.p y2, t0, y2, flag=dsign``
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
                                       ``nextd stream=1``,
                                       ``blind.n k, stream=0, win=5``
KLD, KST, RND                          ``kld.n d``, ``kst.n d``, ``rnd.p z``
BR, BRX                                ``br !zero, label``,
                                       ``brx aclass_m3, label``
JMP, CALL, RET, END, NOP, SYNC         ``call dbl_m3``
LDCNT, LOOP                            ``ldcnt c0, nw.p``, ``ldcnt c1, 12``,
                                       ``loop c0, label``
FAIL, SETF                             ``fail SIG_INVALID``, ``setf inf=1``
=====================================  ========================================

The long micro-ops of MODEXP name store values of the bound region as ``v0``
to ``v31`` and a long operand by its first register, which must be a multiple
of 8. They take no modulus suffix. Switches are written ``name=1`` and default
to 0.

=========================================  ====================================
Micro-op                                   Example
=========================================  ====================================
LBIND                                      ``lbind r24``, ``lbind r24, whole=1``
LMUL                                       ``lmul v1, v1, v1``,
                                           ``lmul v1, v3+idx0, v1``,
                                           ``lmul v1, v1, one=1``
LRMOD                                      ``lrmod v3``
LDBL, LCOPY                                ``ldbl v1, v3``, ``lcopy v1, v3``
LCMP                                       ``lcmp v4, v0``
LMVI, LMVO                                 ``lmvi v4, r8, check=1``,
                                           ``lmvo r0, v1``
PRE LCHK                                   ``lchk r24, r0``
SCAL LWIN                                  ``lwin r16, win=4, first=1``
LOAD, STORE of a long operand              ``load r16, opnd=2, long=1,
                                           elen=1``, ``store r0, r24,
                                           long=1``
=========================================  ====================================

Only the first source of a long micro-op takes an index mode, and only when
it is a store value, so ``v3+idx0`` is entry d of a table that starts at v3.
FAIL takes any status of ``ISK_ST_``, MODULUS (16) included.

A SEL takes exactly one condition: ``pick=a`` or ``pick=b`` (source 0),
``idx0=J`` or ``idx1=J`` for the index of stream 0 or 1 equal to J (source 1),
or ``flag=NAME`` for a set flag (source 2). The condition true picks the first
source. KLD and KST leave the key slot zero, because the sequencer fills it
in.

Field names are the ``ISK_CF_`` names, plus ``TAB_X`` (32) and ``TAB_Y``
(33). A field may add a number (``TAB_X+6`` is the x of 7G) or be a plain
number. Field ``ORDER`` (14) holds the group-order record. Flag names for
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
SIGN        sign              ECDSA signature with the slot's key (build F)
ECDH        ecdh              x of d Q with the slot's key, after a check of
                              n Q on a context without the group-order record
                              (build F)
KEYGEN      keygen            new key into the slot, Q = d G (build F)
MODEXP      modexp            b^e mod m to 4,096 bits on a bound lane
==========  ================  ==================================================

The entries of SIGN, ECDH and KEYGEN are marked ``full``, so the sequencer of
build V rejects them as BAD_OPCODE.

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

Build-F routines
~~~~~~~~~~~~~~~~

The build-F programs live in ``60_complete.uc`` and ``65_sign.uc``. Their
point routines use homogeneous projective coordinates (x = X / Z, y = Y / Z)
and the complete formulas of Renes, Costello and Batina, so one sequence of
micro-ops serves every pair of inputs, including equal points, opposite
points and the point at infinity (0 : 1 : 0). The accumulator is (r0, r1, r2)
in Montgomery form, the second operand (r3, r4, r5), and r6 to r13 are
scratch. The routines work in place on the accumulator and keep the operand.

=====================  =========================================================
Routine                Effect
=====================  =========================================================
cdbl_CLASS             doubles the accumulator
cmadd_CLASS            adds the affine operand (r3, r4), which must be finite
cadd_CLASS             adds the projective operand (r3, r4, r5)
gmul_CLASS             k G over the width-5 regular stream 0 and the G table
qtab_build_CLASS       builds Q, 3Q, 5Q, 7Q from the affine (r3, r4)
qmul_CLASS             d Q over the width-3 regular stream 0 and the Q table
projective_x           plain affine x into r8, through ``inv_p``
projective_xy          the same, and plain affine y into r9
peer_load              loads operand 0 as a point, checks its range (RANGE) and
                       the curve equation (NOT_ON_CURVE), and returns CARRY set
                       when the context has no group-order record
=====================  =========================================================

The a = 0 forms follow the paper's algorithms 7, 8 and 9 with 3b from
B3_M, the a = -3 forms algorithms 4, 5 and 6 with b from B_M, and the generic
forms algorithms 1, 2 and 3 with A_M and B3_M. Their registers were assigned
so that the result lands in place. Doubling by 2, 3, 4 or 8 is one MSML.

The products of each routine are these.

=======  ====  =====  ====
a        cdbl  cmadd  cadd
=======  ====  =====  ====
0        9     13     14
-3       13    13     14
generic  16    16     17
=======  ====  =====  ====

gmul reads the first digit, picks its table entry and starts the accumulator
at (x z, y z, z) with z from ``rnd.p``. Every later digit takes five
doublings and one mixed addition, so a digit costs 58 products for a = 0, 78
for a = -3 and 96 for generic a. The G table entry is picked by reading all
16 entries of the context store (32 CLDs) and keeping the wanted one with 30
index selects, and the sign of the digit is applied by an MNEG and a select
on DSIGN.

qtab_build doubles Q once, adds Q by a mixed addition and 2Q twice by full
additions. Entry k, coordinate c of the table sits in register 16 + 4k + c,
so the entries share their banks. qmul starts the accumulator at the first
digit's entry times a random z and takes three doublings and one full
addition per later digit: 41 products for a = 0, 53 for a = -3 and 65 for
generic a. Nine selects pick the entry from the registers.

SIGN, ECDH and KEYGEN
~~~~~~~~~~~~~~~~~~~~~

SIGN loads the digest as VERIFY does (kind digest, then DIGEST), loads d by
KLD and fails KEY_INVALID when d is zero or not below n. It then draws k by
``rnd.n``, blinds it into stream 0 with w = 5 and runs gmul. The affine x is
then reduced mod n, and the way it is reduced is chosen by a compare of
P_MINUS_N with N over p's words, which depends on the curve alone.

When p - n is not above n, as on every named curve, x is below 2n. x + (p - n)
mod p is then below x exactly when x >= n (P_MINUS_N is zero when p <= n), and
a select on LT keeps the right value. When p > 2n, x is recoded into stream 0
in 1-bit windows over bitlen(p) and reduced by Horner's rule. Each bit doubles
the remainder by an MADD mod n and adds one or zero by a second MADD, picked
by a select on the digit index. Every bit takes one NEXTD, three ALU micro-ops
and two control micro-ops, and the digit is never branched on.

s = k^-1 (e + r d) takes one Fermat inversion of k R by ``inv_n`` and four
products. A zero r or s sends the program back to the draw of k.

ECDH runs ``peer_load``, loads and checks d as SIGN does, blinds d into
stream 0 with w = 3, builds the Q table and runs qmul. A zero Z fails
INFINITY, and otherwise x is stored as a field element.

``peer_load`` reads field 14 by a CLD while the coordinates load and adds it
to itself once the range checks are done. The record is zero when the group
order is certainly n and all ones otherwise, so CARRY is set exactly for a
context without the record. CARRY is the one flag that the compares of the
curve check leave alone, so the branch on it after the return waits for
nothing. On a named curve ECDH therefore spends one ALU micro-op, one AUX
micro-op and one branch more than before, and no micro-op depends on the key.

When CARRY is set, ECDH computes n Q as (n - 1) Q + Q on the variable-time
routines, because Q is public and a wNAF stream needs a scalar below n. It
recodes n - 1 into stream 1 and zero into stream 0, runs ``qtab_raw`` and
``ladder_raw``, and adds Q by ``madd_raw``. INF then means that n Q is the
point at infinity, and the program goes on to the KLD with Q in (x2, y2).
Otherwise it fails SUBGROUP. Both outcomes come before the KLD and the first
entropy draw, so a rejected peer reads no key and draws no entropy.

KEYGEN draws d by ``rnd.n``, writes it to the key slot by KST, blinds it with
w = 5 and runs gmul. A SYNC before the two STOREs keeps Q from being written
before the key slot.

The programs use these registers besides the routines' r0 to r15.

==========  =======================================================
Register    Use
==========  =======================================================
r16..r23    G table scratch (gmul), four pairs in rotation
r16..r30    Q table (ECDH), 2Q in r19, r23 and r27 while it is built
r24         digest (SIGN)
r25         e (SIGN)
r26, r27    r and s (SIGN)
r28         k (SIGN)
r29         d (SIGN, ECDH until the BLIND, KEYGEN)
r30         R^2 mod n (SIGN)
==========  =======================================================

Each program draws its entropy in this order: SIGN the words of k, lambda
and then the words of z, again for every redraw; ECDH lambda and then the
words of z; KEYGEN the words of d, lambda and the words of z.

Constant-time rules
~~~~~~~~~~~~~~~~~~~

No branch, loop count, register number or constant-store field of the
build-F programs depends on the key, the nonce, lambda, z, the exponent of
MODEXP or anything computed from them. The programs branch only on the
a-class, on DEND (the digit count depends on the curve alone, or on the class
of N and Le in MODEXP), on ZERO after LWIN, on P_MINUS_N against N in SIGN,
on public results (a zero r or s, a zero Z of the shared point) and on the
checks of the inputs. Table entries are read whole and picked by selects, the
digit's sign is applied by a select, and the Fermat inversions run over the
public exponents p - 2 and n - 2. MODEXP picks its table entry by the index
mode of an LMUL, which names a store value that the lane reads in the same
cycles whichever it is.

``test_ucode.py`` checks these rules by trace. For each curve and program it
runs 20 random keys and entropy streams (3 with ``--quick``) and requires the
same sequence of executed micro-ops, each given by its address and its word
with the index modes applied. A SEL keeps its condition source in the word,
because the pick is data to the ALU. A SIGN whose first nonce makes s zero
must give the trace of a normal SIGN with one whole attempt repeated.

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
VERIFY and CTX_LOAD keep the routines without these checks, and VERIFY falls
back on the ``_raw`` routines only when a point at infinity was missed.

KEY_CHECK and PCHECK check only the range and the curve equation, so the
order of the point does not matter to them. DECOMPRESS of the x of a point
with y = 0 gives y = 0 whatever ``Y_ODD`` asks for.

CTX_LOAD
~~~~~~~~

The program loads p and n raw and runs MODCHK on p, then a SYNC, because the
MODCHK of n and every micro-op with msel p need p's modulus table entry. A
second SYNC follows the MODCHK of n. a, b and G must be below p (CTX_PARAM).
R^2 is R mod m doubled ``nw`` times and then squared six times in Montgomery
form. P_MINUS_N is p - n only when p > n. The program compares the word counts
of p and n with the two loop counters before it subtracts, because a plain
subtraction over p's words would truncate an n that has one word more.

The program then writes the group-order record into field 14: zero when
2n > p + 1 + 2^(c + 1) with c = ceil(bitlen(p) / 2), all ones over p's words
otherwise. The test is made as n > (p >> 1) + 1 + 2^c, because p + 1 is even
and the right side then fits p's words. When P_MINUS_N is zero (n at or above
p) the record is zero at once, so the case of an n with a word more than p
never reaches the subtraction. 2^c is formed by a loop that doubles a one by
an ADD on every second count of a LOOP counter loaded with bitlen(p), which
gives ceil(bitlen(p) / 2) doublings without a divide. The last SUB sets LT
exactly when the bound is below n, and a select on LT picks zero or the all
ones formed by 0 - 1. For a 256-bit p the loop adds 128 ADDs and 256 LOOPs to
the load.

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
mixed addition and two Jacobian additions without the P = Q tests. It leaves Q and 3Q in r16, r20, r17,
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

When that compare fails too and r + n < P_MINUS_N, so r + 2n < p, further
candidates exist, which happens only on a curve with p > 2n. The program
then converts the result by ``to_affine``, recodes the affine x in 1-bit
windows over bitlen(p) and reduces it mod n by Horner's rule (an MSML by 2
and, for a one bit, an MADD of one per bit), and compares the remainder with
r. r is kept in r31 through the inversion.

Points of any order
~~~~~~~~~~~~~~~~~~~

The Q table and the ladder of VERIFY take Q of any order without a test per
operation. A doubling of a point with y = 0 gives Z = 0 and leaves INF clear,
and an addition to an accumulator with such a Z gives Z = 0 again and never
sets INF. Its difference H is -X Z2^2, which is not zero for the (X : Y : 0)
with Y^2 = X^3 that a doubling leaves, and the sum is then (0 : 0 : 0), which
takes the P = Q branch and doubles to (0 : 0 : 0). So once Z is zero without
INF, it stays zero to the end. In the table, Z of 7Q is the product of Z of 2Q, the H of each of
the three additions and Z of the earlier entries, so it is zero exactly when Q
has order 2, 3, 5 or 7 and some entry went wrong.

The program therefore makes two compares. A zero Z of 7Q sends it to
``verify_raw_table``, which loads and converts Q again and runs ``qtab_raw``
and ``ladder_raw`` on the streams already recoded. A zero Z of the ladder's
result with INF clear sends it to ``verify_raw``, which loads r and the digest
again, recodes u1 and u2 from w, which the ladder leaves in r14, and does the
same. Both return to the final check, where the ``_raw`` routines guarantee a
nonzero Z whenever INF is clear, so the fallback runs at most once. On a
curve of prime order neither branch is taken, and the fast path costs two
CMPs and two branches more than before.

Multiplications
~~~~~~~~~~~~~~~

The simulator counts the micro-ops of each program. ``make test-ucode`` prints
the counts of the last valid verification per curve, which has an 80-byte
digest. It gave these counts.

==========  =====  =====  ===  =======
Curve       MMUL   ALU    AUX  Control
==========  =====  =====  ===  =======
secp256k1   3,411  3,770  700  2,265
P-256       3,619  3,989  696  2,244
==========  =====  =====  ===  =======

The counts vary by a few percent with the density of the wNAF digits. The
inversion of s takes about 340 products for a 256-bit n: 7 for the table, 4
per woven window and 3 plus a product per nonzero digit in the loop. The
3-bit windows cost about 15 products more per verification than 4-bit windows
would, because a 4-bit table does not leave registers for the Q table. The
simulator counts micro-ops but does not model issue timing, so the gain from
the woven part is not measured here.

``make test-ucode`` also prints the counts of the build-F programs per curve,
for one nonce draw in SIGN. They do not vary with the key or the entropy.

================  =======  ======  ======  =====  =======
Program, curve    n bits   MMUL    ALU     AUX    Control
================  =======  ======  ======  =====  =======
SIGN secp160r1    161      4,120   7,403   2,168  1,509
SIGN secp256k1    256      4,735   5,568   3,100  2,398
SIGN P-256        256      5,887   10,443  3,100  2,251
SIGN P-384        384      8,402   14,443  4,331  3,422
SIGN P-521        521      11,169  18,923  5,697  4,671
ECDH secp256k1    256      4,952   6,200   812    1,863
ECDH P-256        256      6,120   11,596  813    1,744
ECDH P-521        521      11,494  21,119  1,523  3,556
KEYGEN secp256k1  256      4,280   5,559   2,835  1,685
KEYGEN P-256      256      5,459   10,434  2,835  1,565
KEYGEN P-521      521      10,250  18,914  5,167  3,229
================  =======  ======  ======  =====  =======

The brainpool curves take the generic forms and cost about a fifth more
products than P-256, P-384 and P-521 of the same size.

MODEXP
~~~~~~

MODEXP works in the long-operand store of the lane it binds. The job's
registers only stage the operands and the result, and every value of the
exponentiation stays in the store. The program follows the interface's order
of checks. The three long LOADs end with RANGE on a nonzero byte above 512
bytes, and a SYNC lets all three report before ``lchk`` can end the job with
MODULUS. b is then moved into the store with ``check=1``, so a b with a
nonzero word at or above N is RANGE by CARRY, and an LCMP with m catches the
rest.

=========  =====================================================
Register   Use
=========  =====================================================
r0..r7     m, later the result
r8..r15    b
r16..r23   e, read piece by piece by LWIN until the end
r24        info word of ``lchk``: m', N and bitlen(m)
=========  =====================================================

=============  ===========================================================
Store value    Use
=============  ===========================================================
v0             m, from which the lane takes the modulus
v1             accumulator X
v3             table entry 0, R mod m (one in Montgomery form)
v4 to v18      entry d = b^d R mod m in v(3 + d), 16 entries for w = 4 and
               8 for w = 3
=============  ===========================================================

The flags of ``lchk`` pick one of three paths. An m of at most 16 words binds
half a store and one of at most 32 words the whole store, both with w = 4,
and a longer m binds the whole store with w = 3. R^2 mod m is formed without
a constant: LRMOD gives R mod m, LDBL doubles it N times into 2^N R, and six
squarings turn that into 2^(64 N) R = R^2 mod m. One product by R^2 converts
b into entry 1, and the table takes 2^w - 2 more products.

The exponent is recoded by LWIN into pieces of at most 128 digits, the top
piece first. Each NEXTD hands out one digit of the piece, DEND ends the piece,
and an LWIN that finds no piece left sets ZERO. Each digit squares X w times
and multiplies it by entry d through ``v3+idx0``. The result is converted by a
product with one, moved to r0..r7 by LMVO and written by the long STORE, which
takes bitlen(m) from r24. An exponent of zero, or an empty one, leaves X at
R mod m, so the result is 1.

Build V skips the product of a zero digit, and it skips the leading zero
digits altogether. X is still one there, so the squarings are left out and
the first nonzero digit only multiplies. A short exponent padded with zero
bytes therefore costs no more than the short one. Build F squares w times
and multiplies for every one of the ``ceil(8 Le / w)`` digits, entry 0
included, so its micro-ops depend on the class of N (up to 16, up to 32,
above) and on Le alone. It ends with a plain END. The sequencer marks the
job secret when it issues the LOAD with ``elen=1``, so the slot is scrubbed
as after SIGN, also when a check fails.

``test_ucode.py`` compares the trace of build F for six values of m, b and e
(three with ``--quick``) per class of N, including b of 0, 1 and m - 1 and
an exponent of zero. An LMUL keeps its index mode in the traced word, because
the entry is data to the lane, which reads every value in the same cycles. A
520-byte exponent with eight leading zero bytes must give the trace of a
512-byte one. The checks also run both builds against Python's ``pow`` at
every word count from 1 to 64, with lengths that are and are not multiples
of 64, on the special values and statuses of the interface, and on
exponents with a single bit at each end of an LWIN piece. Each form of the
long micro-op syntax is assembled and its fields compared with
``rtl/isk_defs.vh``, and malformed forms must be refused.

With a full-length exponent and random m, b and e, the simulator counted
these long micro-ops in ``make test-ucode``. The squarings include the six
for R^2, and the table count includes the product that converts b. Each run
also takes one LBIND, two LMVIs, one LCMP, one LRMOD, one LDBL, one LCOPY,
one LMVO and one product with one. At 4,096 bits build F squares 4,098
times, because the 1,366 digits of 3 bits reach two bits above e.

=======  =====  =========  =====  =======  ==========  ========
Bits     Build  Squarings  Table  Window   Long total  Control
=======  =====  =========  =====  =======  ==========  ========
1,024    V      1,022      15     242      1,288       771
2,048    V      2,050      15     484      2,558       1,529
4,096    V      4,101      7      1,191    5,308       3,957
1,024    F      1,030      15     256      1,310       529
2,048    F      2,054      15     512      2,590       1,047
4,096    F      4,104      7      1,366    5,486       2,775
=======  =====  =========  =====  =======  ==========  ========

The build-V counts vary with the number of zero digits in e, and
``make test-ucode`` prints them for its own random values.

HASH micro-op
-------------

HASH (``ISK_UOP_HASH``, build F) runs SHA-512 on ``isk_sha`` over FIELDS
registers from srca up, followed by the message stream of descriptor operand
OPND when STREAM is set, and writes the digest to dst. The immediate holds
the rest, with positions in ``ISK_HS_*`` of ``rtl/isk_defs.vh``.

=======  ======  ===========================================================
Field    Bits    Meaning
=======  ======  ===========================================================
FIELDS   2:0     fields, 0 to 7, in registers srca to srca + FIELDS - 1
                 modulo 32
FLEN     4:3     length of every field, 0 for 32 bytes, 1 for 64 and 2 for
                 72, while 3 is BAD_OPCODE
STREAM   5       the message stream follows the fields
OPND     7:6     descriptor operand that ``isk_dma`` streams
POLY     8       also write the polynomial hash of the stream to PDST, under
                 the key in bits 127:0 of KEY, which is BAD_OPCODE without
                 STREAM
KEY      13:9    register of the polynomial key
PDST     18:14   register of the polynomial hash
--       23:19   ignored, write zero
=======  ======  ===========================================================

A field of L bytes is bytes 0 to L - 1 of its register in little-endian
order, and the digest is written as a little-endian integer, digest byte 0
in bits 7:0. ED_SIGN's three hashes take FIELDS 1 with STREAM clear for h,
FIELDS 1 with STREAM set for r, and FIELDS 2 with R and A in consecutive
registers and STREAM set for k, each with FLEN 0. Both stream HASHes set
POLY with the same key, and the program compares their PDST registers to
find MSG_CHANGED. CTX_LOAD's curve tag takes FIELDS 7 and FLEN 2 over F, p,
c1, c2, Gx, Gy and n in consecutive registers, and its tag is bits 127:0 of
dst. KEY must not be one of the field registers, and dst and PDST must be
neither a field register nor KEY. The microarchitecture guide defines the
polynomial hash and the stream.

Limits
------

The CTX_LOAD table build assumes that no sum in the batch meets P = Q or
P = -Q, which holds when G has order n, because n has at least 160 bits. The
inversions mod n in VERIFY and SIGN are Fermat's, as in OpenSSL, so on a
composite n VERIFY gives OpenSSL's answer but SIGN's s is not a signature in
the usual sense. FEXP loads e with kind elem, so it takes any e that fits
``nw`` words of m, and a wider e is RANGE.

On a curve with p <= 2n, SIGN reduces x mod n in p's words and then reads r
over n's words. This
needs n to take no more 256-bit beats than p, which fails only when p has
exactly 256 or 512 bits and n one bit more. No named curve is such a curve.
