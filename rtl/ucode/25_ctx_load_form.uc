# Context load of the E and M forms

# CTX_LOAD branches by form after it has stored p, n and their constants and
# before it loads operand 1. At the branch the context holds P, N, ONE_P,
# ONE_N, R2_P and R2_N, FORMCHK has passed, and these registers are live.
#
#   r20  p, raw
#   r21  n, raw
#   r22  R mod p
#   r23  R mod n
#   r28  R^2 mod p
#   r29  R^2 mod n
#
# Form E continues at ctx_load_e and form M at ctx_load_m. A branch that has
# stored all its constants jumps to ctx_load_commit, which needs no register,
# and a failed check jumps to ctx_load_param, which ends the job with
# CTX_PARAM.

# Ladder registers, shared with 86_montgomery.uc
.reg ladder_u = r16
.reg a24 = r17
.reg ladder_x2 = r18
.reg ladder_z2 = r19
.reg ladder_x3 = r20
.reg ladder_z3 = r21

.reg mont_a = r24
.reg gu = r26
.reg gv = r27
.reg curve_order = r30
.reg twist = r31

  # Load A and G, all below p
ctx_load_m:
  load.p mont_a, opnd=1
  load.p gu, opnd=2, part=hi
  load.p gv, opnd=2, part=lo
  cmpm.p mont_a
  br !lt, ctx_load_param
  cmpm.p gu
  br !lt, ctx_load_param
  cmpm.p gv
  br !lt, ctx_load_param

  # Reject A = 2 and A = -2
  seti.p t0, value=2
  cmp.p mont_a, t0
  br eq, ctx_load_param
  madd.p t1, mont_a, t0
  cmp.p t1, t1
  br zero, ctx_load_param

  # Check h n against the Hasse interval
  hn curve_order
  hasse curve_order

  # Store h n and the twist order 2p + 2 - h n
  seti.p t1, value=1
  add.p twist, p_raw, t1
  add.p twist, twist, twist
  sub.p twist, twist, curve_order
  cst curve_order, field=HN
  cst twist, field=TWIST

  # Count the subtractions of n that take h n to zero
  copy.p t2, curve_order
  seti.p t3, value=0
ctx_load_m_cofactor:
  add.p t3, t3, t1
  sub.p t2, t2, n_raw
  br !zero, ctx_load_m_cofactor
  cst t3, field=COFACTOR

  # Convert (A - 2) / 4 and G
  msub.p a24, mont_a, t0
  mhalf.p a24, a24
  mhalf.p a24, a24
  mmul.p a24, a24, r2p
  mmul.p mont_a, mont_a, r2p
  mmul.p gu, gu, r2p
  mmul.p gv, gv, r2p
  cst a24, field=A24_M
  cst gu, field=GX_M
  cst gv, field=GY_M

  # Check G against v^2 = u^3 + A u^2 + u
  mmul.p t0, gu, gu
  madd.p t1, gu, mont_a
  mmul.p t2, gv, gv
  mmul.p t0, t0, t1
  madd.p t0, t0, gu
  cmp.p t0, t2
  br !eq, ctx_load_param

  # Check n G at infinity, where the ladder gives Z = 0
  fixed.n n_raw, stream=0, win=1
  copy.p ladder_u, gu
  call mont_ladder
  cmp.p ladder_z2, ladder_z2
  br !zero, ctx_load_param
  jmp ctx_load_commit
