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
same for SIGN, ECDH and KEYGEN, ``--curves-m curve25519`` for the M-form
checks, ``--curves-e edwards25519,e255`` for the E-form checks, ``--no-modexp``
to leave out MODEXP, ``--jobs N`` for the number of worker processes and
``--seed N``. ``--curves= --curves-f= --curves-m= --curves-e=`` runs the
MODEXP checks alone, which takes a few seconds. The checker prints a line per curve as each group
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
or a long product whose operand is not below m. It also gives each job
``chain``, the length of its longest chain of dependent products. A result
takes the largest chain of its sources, plus one for an MMUL, and a branch on
a flag passes the chain of the flag's writer to every later micro-op, because
the sequencer fetches nothing past the branch until the flag is known. The checks in ``dv/unit/ucode/test_ucode.py`` take curve
parameters from ``openssl ecparam`` at run time and compare every result with
plain Python arithmetic and a Python ECDSA signer and verifier.

The simulator runs the build-F opcodes only when it is built with
``full=True``, as the sequencer of build F does. ``Machine.run`` takes the
descriptor's flags byte and its cofactor byte (``cofactor=``). It completes a
job with FORM when its entry's form set excludes the context's form, after
BAD_OPCODE, and with CTX_INVALID on a context whose last CTX_LOAD failed. A
CTX_LOAD that ends with OK gives its context the job's form and the EdDSA
mark. The checker hands each job a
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
``.entry SIGN, sign, full, forms=W``  entry point of an opcode; the
                                      options are optional, ``full`` marks
                                      an opcode that only build F accepts
                                      and ``forms`` lists the curve forms it
                                      runs on (default all)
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
                                       elem, digest, raw, sig),
                                       ``load.n s, opnd=1, part=lo, kind=sig,
                                       le=1, exact=1``
STORE                                  ``store.p ax, elem=1``,
                                       ``store.p ax, elem=0, le=1``
CLD, CST                               ``cld.p bx, field=TAB_X+idx0``,
                                       ``cst.n r29, field=R2_N``
PRE                                    ``modchk.p r22, r20``, ``aclass r24``,
                                       ``formchk``, ``hn r5``, ``hasse r5``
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
FAIL takes any status of ``ISK_ST_``, MODULUS (16), FORM (17) and
MSG_CHANGED (18) included.

A SEL takes exactly one condition: ``pick=a`` or ``pick=b`` (source 0),
``idx0=J`` or ``idx1=J`` for the index of stream 0 or 1 equal to J (source 1),
or ``flag=NAME`` for a set flag (source 2). The condition true picks the first
source. KLD and KST leave the key slot zero, because the sequencer fills it
in.

Field names are the ``ISK_CF_`` names (``D_M``, ``SQRTM1_M``, ``HN``,
``CURVE_TAG`` and so on), plus ``TAB_X`` (32) and ``TAB_Y`` (33). A field may add a number (``TAB_X+6`` is the x of 7G) or be a plain
number. Field ``ORDER`` (14) holds the group-order record. Flag names for
BR and SETF are the ``ISK_FLAG_`` names in lower case, and BRX conditions are
the ``ISK_XCOND_`` names in lower case. A ``!`` before a condition inverts it.

An ``.entry`` with ``forms=`` takes the form names ``W``, ``E``, ``M`` and
``EDDSA`` joined by ``|``, for example ``forms=W|E``. ``EDDSA`` admits an E
context whose p has 255 bits and p = 5 mod 8, so ``forms=EDDSA`` admits only
those and ``forms=E`` every E context. The assembler writes the set as the
``forms`` output of the entry table, bit ``ISK_FMASK_*`` per name, and the
sequencer completes a job on any other form with FORM. CTX_LOAD and MODEXP run
on every form and refuse a ``forms=`` option.

Curve forms
-----------

A job has a form: for CTX_LOAD the ``FORM`` flags of its descriptor (3
included), for MODEXP W, and for every other job the form of its context when
it starts. ``brx form_e`` and ``brx form_m`` branch on it, and ``brx derive``
on the descriptor's ``DERIVE`` flag. The sequencer also writes the job's
form into imm[5:4] and the descriptor's cofactor byte h into imm[15:8] of
every PRE micro-op, so the assembler leaves those bits zero. For a CTX_LOAD,
the one job that runs FORMCHK, the job's form is its ``FORM`` flags.

=======  ======================================================================
PRE      Effect
=======  ======================================================================
FORMCHK  CTX_PARAM unless ``FORM`` is 0, 1 or 2, unless p = 1 mod 4 when it is
         1 (E), and unless h is nonzero when it is 1 or 2. It reads p's
         modulus table entry, so it follows the MODCHK of p.
HN       dst = h n as a plain integer of up to 529 bits over all nine words,
         with n from the modulus table
HASSE    srca holds h n; CTX_PARAM unless (p + 1 - h n)^2 <= 4 p and
         n^2 > 16 p, as plain integers
=======  ======================================================================

A LOAD or STORE with ``le=1`` reads or writes a little-endian string, byte 0
least significant. The element, raw and signature kinds keep the big-endian
range rules with the excess bytes at the end of the string, so an element of
33 bytes whose last byte is zero loads like the 32 bytes before it. With
``part=hi`` the first half of the string is the value, with ``part=lo`` the
second half, each a little-endian integer on its own. A little-endian digest
loads whole into one register of nine words, without a range check and
without the digest length that SCAL DIGEST needs; bytes past the first 72 are
dropped.

``exact=1`` makes any length but one RANGE, checked before every other rule
of the load. With L = ceil(bitlen(m) / 8) for the micro-op's modulus, the
length must be L for a whole element, raw or signature operand, and 2 L for a
half part or a digest. ED_VERIFY thus loads A, R and S and the digest with
``.p`` as 32, 64, 64 and 64 bytes, and XDH loads u as exactly
ceil(bitlen(p) / 8) bytes. ``le`` and ``exact`` do not combine with
``long=1``.

Programs
--------

==========  ================  ==================================================
Opcode      Entry             Program
==========  ================  ==================================================
CTX_LOAD    ctx_load          checks, R^2 for both moduli, then by form W
                              constants and table, or ``ctx_load_e`` (E) or
                              ``ctx_load_m`` (M)
VERIFY      verify            ECDSA verification
KEY_CHECK   point_check       range and curve check of a public key
DECOMPRESS  decompress        square root by exponent (p + 1) / 4
FADD..FEXP  fadd..fexp        raw field commands, mod n when MOD_N is set
PADD        point_add         affine sum, INFINITY when the sum is at infinity,
                              on E ``ed_point_add``
PDBL        point_double      affine double, INFINITY when y = 0, on E
                              ``ed_point_double``
PCHECK      point_check       same program as KEY_CHECK, on E
                              ``ed_point_check``
PMUL        point_multiply    k P by width-4 wNAF, on E
                              ``ed_point_multiply``, on M ``mont_pmul``, u of
                              k (u, v) by the x-only ladder
PMUL2       point_multiply2   s P + t Q, as two ladders and one addition, on
                              E ``ed_point_multiply2``
ED_VERIFY   ed_verify         Ed25519 verification on an EdDSA context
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
form. The program stores p, n, R mod p, R mod n and both R^2 before it reads
operand 1, and then branches by form as described in `Montgomery form`_.
P_MINUS_N is p - n only when p > n. The program compares the word counts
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

Montgomery form
~~~~~~~~~~~~~~~

On an M context CTX_LOAD and PMUL run the x-only Montgomery ladder of RFC
7748 section 5 on v^2 = u^3 + A u^2 + u. The programs live in
``25_ctx_load_form.uc`` (the M branch of CTX_LOAD) and ``86_montgomery.uc``
(the ladder and PMUL).

CTX_LOAD stores p, n and their constants first. FORMCHK then checks the form
and the cofactor, and ``brx form_e`` and ``brx form_m`` leave for
``ctx_load_e`` and ``ctx_load_m``. These registers are live at the branch.
A branch that has stored its constants jumps to ``ctx_load_commit``, which
needs no register, and a failed check jumps to ``ctx_load_param``.

========  ===================================
Register  Value at the form branch
========  ===================================
r20       p, raw
r21       n, raw
r22       R mod p
r23       R mod n
r28       R^2 mod p
r29       R^2 mod n
========  ===================================

``mont_ladder`` starts from (1 : 0) and (u : 1) and runs one step per digit of
stream 0, most significant first. SCAL FIXED with w = 1 gives bitlen(m)
digits, so PMUL takes bitlen(p) steps and the check of n G bitlen(n) steps. A
step is the macro ``mont_step_ops``, one differential addition and one
doubling with a24 = (A - 2) / 4. It takes 10 products (four squarings, five
products and the product by a24), 8 modular additions and subtractions, and
one NEXTD and three control micro-ops. A one bit runs the macro with the
registers of the two points exchanged, in place of RFC 7748's conditional
swap. The macro writes only its four point registers and t0 to t5, so a
constant-time program can swap the points by SELs at fixed registers and run
it once per bit.

==========  =========  ===============================================
Register    Name       Use
==========  =========  ===============================================
r16         ladder_u   u of the difference, Montgomery form
r17         a24        (A - 2) / 4, Montgomery form
r18, r19    ladder_x2  X and Z of the result
            ladder_z2
r20, r21    ladder_x3  X and Z of the result plus (u : 1)
            ladder_z3
r6..r11     t0..t5     scratch
==========  =========  ===============================================

For u not zero and A^2 != 4 no step meets (0 : 0), whether u belongs to the
curve or to its quadratic twist, so Z is zero exactly when the multiple is the
point at infinity. Leading zero bits keep (1 : 0) and (u : 1) up to a factor.
For u = 0 every sum is (0 : 0), the ladder ends with Z = 0 and the result is
zero, which is the u of (0, 0) and the u that PMUL returns for the point at
infinity alike.

PMUL loads u and k as elements of p. A u not below p is RANGE. A k below p
goes on at once, and a larger one is shifted right bitlen(p) times and must
then be zero (RANGE otherwise), so only a k at or above p pays the 2
bitlen(p) micro-ops of the test. The ladder starts from u R. A zero Z stores
u = 0. Otherwise ``inv_p`` inverts Z and two products give the plain X / Z.

The M branch of CTX_LOAD checks A, Gu and Gv against p, rejects A = 2 and
A = -2 by a compare and an MADD, runs HN and HASSE, stores the constants,
checks G on the curve and runs the ladder over n from Gu, which must end with
Z = 0. Every failure is CTX_PARAM. M contexts have no table, no group-order
record and no a-class, and A_M, B_M and B3_M stay unwritten.

==========  =============================================================
Field       Value
==========  =============================================================
A24_M       (A - 2) / 4, Montgomery form
GX_M, GY_M  Gu and Gv, Montgomery form
HN          h n
TWIST       2 p + 2 - h n, the order of the quadratic twist
COFACTOR    h
==========  =============================================================

h reaches the program only through HN, so the program counts the
subtractions of n that take h n to zero, at most 255 of them. HN and TWIST
are written over p's words, and TWIST is formed by ADD and SUB over them. When
bitlen(p) is a multiple of 64 the twist order can need one bit more. The
field then holds the order less 2^(64 nw), a value below 2 sqrt(p) + 1, where
a true order is at least p + 1 - 2 sqrt(p), so the reader can tell the two
apart. curve448 is such a curve. Its twist order has 449 bits, and its field
holds the order less 2^448. h n is stored the same way, which no curve in the
checks needs.

``make test-ucode`` prints the counts of CTX_LOAD and of one PMUL with a
scalar of bitlen(p) bits. These came from curve25519 and curve448.

=====================  =====  =====  ===  =======
Program, curve         MMUL   ALU    AUX  Control
=====================  =====  =====  ===  =======
CTX_LOAD curve25519    2,549  2,073  279  793
PMUL curve25519        3,061  2,049  523  1,540
CTX_LOAD curve448      4,479  3,615  472  1,374
PMUL curve448          5,377  3,593  909  2,698
=====================  =====  =====  ===  =======

Of PMUL's products on curve25519, 2,550 are the ladder's 255 steps and about
500 the Fermat inversion in 1-bit windows.

``dv/unit/ucode/test_montgomery.py`` runs the M checks under ``make
test-ucode``, on curve25519 and curve448 (curve25519 alone with ``--quick``).
It takes the expected u from a double-and-add over the affine group law of
B v^2 = u^3 + A u^2 + u, with B = 1 for points of the curve and the least
nonsquare B for points of the twist, never from the ladder. It also checks the
vectors of RFC 7748 section 5.2 in ``dv/tests/cases/xdh_rfc7748.txt`` as PMUL
with the clamped scalar (the 1,000 iterations only without ``--quick``), and
compares random X25519 and X448 derivations with ``openssl pkeyutl
-derive``. The cases include u = 0, u = 1, u = p - 1, the points of order 8 on
curve25519, twist points, k of 0, 1, n, h n and 2^bitlen(p) - 1, the RANGE
cases, every field of CTX_LOAD, a failure of each CTX_LOAD check, and FORM for
the point commands that M does not define. Neither named curve has a point of
order 2 besides (0, 0), so the checks also run PMUL on a copy of the loaded
context whose A24_M belongs to a random A with A^2 - 4 a square, which PMUL
accepts because it reads no other constant of A. ``--curves-m random`` runs
the same checks on the M curves of ``dv/tests/cases/curves_em.txt``, whose
orders come from PARI/GP.

Edwards form
~~~~~~~~~~~~

On an E context the point commands, the E branch of CTX_LOAD and ED_VERIFY
work on -x^2 + y^2 = 1 + d x^2 y^2 in the extended coordinates of Hisil,
Wong, Carter and Dawson (x = X / Z, y = Y / Z, T = X Y / Z). The routines
live in ``80_edwards.uc``, the point commands in ``82_ed_points.uc``,
ED_VERIFY in ``84_ed_verify.uc`` and the E branch of CTX_LOAD in
``88_ed_ctx_load.uc``. CTX_LOAD rejects a d that is a square, so the unified
formulas hold for every pair of points, the neutral element (0, 1), equal and
opposite points and points of small order included. No routine tests for a
special case, and no E program completes with INFINITY.

The accumulator keeps T as the two factors E and H of the last doubling or
addition, and the next addition forms T = E H as its first product. A doubling
thus takes 7 products and never forms T, which a chain of doublings does not
need.

==========  =========  ==================================================
Register    Name       Use
==========  =========  ==================================================
r0..r2      ex..ez     X, Y, Z of the accumulator, Montgomery form
r3, r4      ee, eh     E and H, with T = E H
r5..r8      cm..cz     cached operand (Y - X, Y + X, 2d T, 2 Z)
r5, r6      ox, oy     affine operand x and y, Montgomery form
r9..r13     u0..u4     scratch
r14, r15    pacc       power and base of ``ed_pow``, otherwise free to
            pbase      the programs
r16..r31               table of P, 3P, 5P, 7P, entry k in r16 + k,
                       r20 + k, r24 + k and r28 + k as cached points, or
                       the powers of ``ed_pow``
==========  =========  ==================================================

==============  ========  ====================================================
Routine         Products  Effect
==============  ========  ====================================================
ed_dbl          7         doubles the accumulator
ed_madd         9         adds the affine (ox, oy), forming 2d x y
ed_add          8         adds the cached operand
ed_negate       0         negates the accumulator
ed_on_curve     4         checks the affine (ox, oy), or fails NOT_ON_CURVE
ed_qtab         41        builds the cached table of the affine (ox, oy)
ed_ladder                 runs stream 0 against the G table and stream 1
                          against the cached table, from the neutral element
ed_pow          14 + 5 w  pbase^e for the 4-bit digits of stream 0 (w
                          windows), the powers pbase^0..15 in r16..r31
ed_to_affine    4 + pow   plain affine (ox, oy) of the accumulator by Z^(p - 2)
ed_encode       4 + pow   the 256-bit encoding of the accumulator into u0,
                          plain y plus 2^255 when x is odd
ed_decode       15 + pow  RFC 8032 decoding of the encoding in u0 into
                          Montgomery (ox, oy), or NOT_ON_CURVE
==============  ========  ====================================================

The bodies are also macros (``ed_dbl_ops``, ``ed_madd_ops``, ``ed_add_ops``,
``ed_cache_ops``, ``ed_curve_ops``), and none of them branches or picks a
register by data, so a constant-time program can run them over regular
digits and pick table entries by selects. The G table holds affine points, so
``ed_madd`` spends two products on 2d x y that a stored third coordinate
would save. The constant store has no room for 16 more fields.

``ed_ladder`` skips the doublings while INF marks the accumulator as still
neutral, and the first addition adds to (0 : 1 : 1) with E = 0 and H = 1. A
negative G digit negates x, and a negative table digit swaps Y - X and Y + X
and negates 2d T.

``ed_decode`` splits the encoding at bit 255, forming 2^255 as the all-ones
value of p's four words shifted right and plus one, and reduces a y not below
p by one subtraction. It computes x = u v^3 (u v^7)^((p - 5) / 8) with
u = y^2 - 1 and v = d y^2 + 1, accepts v x^2 = u, multiplies x by SQRTM1_M when
v x^2 = -u, and fails NOT_ON_CURVE otherwise. x then takes the parity of the
sign bit by an MNEG, which leaves x = 0 at zero whatever the sign bit says.

Raw commands on E
~~~~~~~~~~~~~~~~~

PCHECK, PDBL, PADD, PMUL and PMUL2 branch by ``brx form_e`` at their first
micro-op. Each point operand is loaded and checked as on W (RANGE, then
NOT_ON_CURVE by ``ed_on_curve``). PMUL runs k P as 0 G + k P through
``ed_qtab`` and ``ed_ladder``, and PMUL2 runs s P that way, converts it to
affine, keeps it in r14 and r15 and adds it to t Q by ``ed_madd``. Every
result goes through ``ed_to_affine`` and is stored as big-endian x and y.

CTX_LOAD of form E
~~~~~~~~~~~~~~~~~~

``ctx_load_e`` starts at the form branch of CTX_LOAD, where FORMCHK has
already checked p = 1 mod 4 and h. It loads d, Gx and Gy and fails CTX_PARAM
for any of them not below p, for d = 0 and for d = p - 1. It stores D_M, D2_M,
GX_M and GY_M, checks G on the curve, and checks d^((p - 1) / 2) = -1 by
``ed_pow``. When p = 5 mod 8 a second ``ed_pow`` stores SQRTM1_M =
2^((p - 1) / 4). The table is built as on W, four points at a time from
2G as a cached operand, with one Fermat inversion by ``inv_p`` per batch.
After a SYNC, ``ed_ladder`` computes (n - 1) G over the new table, and the
load commits only when it equals -G, which is n G = (0, 1) with a scalar
that the wNAF recoder accepts.

ED_VERIFY
~~~~~~~~~

ED_VERIFY loads every operand with ``exact=1`` and ``.p``, so operands of
other lengths than 32, 64 and 64 bytes give RANGE. S not below n gives
SIG_INVALID. The two 256-bit halves of the digest are loaded as
little-endian elements and each is reduced below n by subtracting n 2^j
where it fits, from the largest j for which n 2^j fits the words of n down
to j = 0. A Montgomery product of the high half by R2_N gives it times
R = 2^256 mod n, and an MADD adds the low half, so k takes one product and a
few dozen ALU micro-ops, and no product sees an operand above n.

The program then decodes A and R together. Both encodings are split at bit
255, A's y is reduced below p, and an R whose y is not below p goes aside to
``ed_decode`` of A alone, which ends the job with NOT_ON_CURVE or
SIG_INVALID. Otherwise ``ed_root_setup`` forms u, v, u v^3 and the powers 1
to 7 of u v^7 for each encoding, A's in r2..r5 and r17..r23 and R's in r8,
r10..r12 and r25..r31, as two blocks of one ``.weave``. One loop then raises
both to (p - 5) / 8 in 3-bit windows with one NEXTD per window, so every
window issues two independent squarings at a time. r16 and r24 hold one for
the first digit, and later zero digits skip their products.

A decodes as in ``ed_decode`` and fails NOT_ON_CURVE first. R is then held
to OpenSSL's comparison of encodings. An R that does not decode, or whose x
is zero with the sign bit set, has no point whose encoding it is and ends
with SIG_INVALID. Otherwise R is the point (x_R, y_R), whose x has the parity
of the sign bit, and no inversion is needed. The program keeps x_R and y_R in
r14 and r15, negates A's x, reloads S, recodes S into stream 0 with w = 6 and
k into stream 1 with w = 4, builds the table of -A and runs ``ed_ladder``
once. The job ends with OK when X = x_R Z and Y = y_R Z, which holds exactly
when the encoding of [S]B - [k]A equals the first 32 bytes of operand 1, and
with SIG_INVALID otherwise. The check that R decodes never changes the
verdict, because a result with y = y_R would give R its x, but it saves the
ladder.

``make test-ucode`` prints the counts of CTX_LOAD, one PMUL and the last RFC
8032 vector on edwards25519, and of one VERIFY on P-256 with a 32-byte digest
for comparison, with the longest chain of dependent products. It gave these
counts. The row marked before is ED_VERIFY as it was when it decoded A alone
and encoded the result by a Fermat inversion of Z.

==============================  =====  =====  =====  =======  =====
Program, curve                  MMUL   ALU    AUX    Control  Chain
==============================  =====  =====  =====  =======  =====
CTX_LOAD edwards25519           4,843  2,161  1,809  5,119    2,405
PMUL edwards25519               2,522  2,405  599    1,970    928
ED_VERIFY edwards25519 before   3,216  2,837  780    2,349    1,331
ED_VERIFY edwards25519          3,253  2,841  734    2,218    1,031
VERIFY P-256                    3,713  4,061  700    2,282    1,049
==============================  =====  =====  =====  =======  =====

Of ED_VERIFY's products, about 340 go to each of the two square roots, which
run side by side, 41 to the table of -A and about 2,500 to the ladder. The
longest chain is the square root followed by the ladder. The chain of the
inversion of Z, about 300 products after the ladder, is gone, and the
square-root windows keep two products of the job in flight where one power
kept one. The simulator does not model issue timing, so the cycles per
verification and the share of busy lanes are not measured here, and no
top-level performance test runs ED_VERIFY yet.

``dv/unit/ucode/test_edwards.py`` runs the E checks under ``make test-ucode``
on edwards25519 and on every E curve of ``dv/tests/cases/curves_em.txt``
(e256, e255, e255b, e255q, e224 and e192), one job per curve. ``--quick``
keeps edwards25519, e255, e255q and e192. It takes expected points from an
affine double-and-add over the Edwards addition law, expected signature
verdicts from ``openssl dgst -verify`` on edwards25519 and from an affine
reference verifier on the other curves, and expected decodings from a Python
decoder written from RFC 8032 with OpenSSL's departures. The reference
verifier compares the RFC 8032 encoding of [S]B - [k]A with R, and on
edwards25519 every verdict it gives is compared with OpenSSL's. The cases are the RFC 8032 section 7.1 vectors in
``dv/tests/cases/ed25519_rfc8032.txt`` (checked against OpenSSL and against a
public key derived from each secret key), random OpenSSL signatures with R,
S or the message changed, S = L, S + L and 2^256 - 1, wrong operand
lengths, A and R with components of order 1, 2, 4 and 8, encodings of A with
y + p or with the sign bit on x = 0, an A that does not decode, every check
of the E branch of CTX_LOAD failing alone, FORM for VERIFY and KEY_CHECK, and
the raw commands on random points, on the points of order 1 to h, on
P + (-P), on the neutral element and with k of 0, 1, 2 and n - 1. R is also
set to any 32 bytes by a message counter that makes [S]B - [k]A a chosen
point: the canonical encoding of a random result and of results of order 1,
2 and 4, the same with the sign bit flipped (which puts the sign bit on x = 0
for orders 1 and 2) and with y + p where it fits 255 bits, an R that does not
decode, R = 2^256 - 1, and an A that does not decode with an R that is out
of range or does not decode, which must give NOT_ON_CURVE.

The random curves take the same context-load, FORM and raw-command checks.
On e255 and e255b, the two EdDSA contexts, ED_VERIFY runs on signatures made
by the RFC 8032 equations with the curve's G and n, changed in R, S or the
message, with S = L, S + L and 2^256 - 1, and on all the cases above. On
e256, e255q (p = 1 mod 8), e224 and e192, CTX_LOAD must leave SQRTM1_M
unwritten where p = 1 mod 8, and ED_VERIFY must complete with FORM.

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

LOAD and STORE immediates
-------------------------

The assembler packs the options of ``load`` and ``store`` into these
immediate bits, and ``isk_dma`` decodes them as the microarchitecture guide
describes. ``le=1`` sets ``LE`` and ``exact=1`` sets ``EXACT`` on a load, and
``le=1`` sets ``LE`` on a store. Neither combines with ``long=1``.

=====  =====  ======  =========================================================
Op     Bits   Field   Meaning
=====  =====  ======  =========================================================
LOAD   1:0    OPND    descriptor operand 0 to 3
LOAD   3:2    PART    0 whole, 1 first half, 2 second half of the string
LOAD   5:4    KIND    0 element, 1 digest, 2 raw, 3 signature half
LOAD   6      LONG    long operand of up to 512 bytes in eight registers
LOAD   7      ELEN    with ``LONG``, pass the effective length to ``isk_scal``
LOAD   8      LE      little-endian string, byte 0 least significant
LOAD   9      EXACT   RANGE unless the length is ``ceil(bitlen(m)/8)``, or
                      twice that for a half or a digest
STORE  3:0    ELEM    element index k, written at k times the element length
STORE  6      LONG    long result from eight registers
STORE  8      LE      little-endian string
=====  =====  ======  =========================================================

A little-endian digest loads the first 72 bytes of its part as one integer of
nine words, with no range check and no digest length, so the 64-byte digest
of ED_VERIFY arrives whole as a 512-bit integer.
=======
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

On M, the check n^2 > 16 p never fails alone. An h n in the Hasse interval
with h at most 255 and p of at least 160 bits gives an n far above 4 sqrt(p),
so a load that fails this check also fails the interval, and the checks can
only show that such a load is rejected. An operand of M's CTX_LOAD with a
nonzero byte above p's words is RANGE, from the LOAD, as on W.

ED_VERIFY reduces the digest halves in the words of n, which hold 256 bits
only when n has more than 192 bits. An EdDSA context whose curve has h n
points has such an n, because h is at most 255, but CTX_LOAD of form E does
not check the number of points. On a context with a shorter n ED_VERIFY
reads the digest and S over n's three words and gives no meaningful verdict.
