# Twisted Edwards routines

# Accumulator (X : Y : Z) with T = E H kept as its two factors
.reg ex = r0
.reg ey = r1
.reg ez = r2
.reg ee = r3
.reg eh = r4

# Operand, cached as (Y - X, Y + X, 2d T, 2 Z) or affine in ox, oy
.reg cm = r5
.reg cp = r6
.reg ct = r7
.reg cz = r8
.reg ox = r5
.reg oy = r6

# Scratch
.reg u0 = r9
.reg u1 = r10
.reg u2 = r11
.reg u3 = r12
.reg u4 = r13
.reg pacc = r14
.reg pbase = r15

# Doubling in place, leaving E and H for the next addition
#
# The formulas of Hisil, Wong, Carter and Dawson for a = -1. No denominator
# can vanish when d is not a square, so every point doubles alike.
.macro ed_dbl_ops
  mmul.p u0, ex, ex
  mmul.p u1, ey, ey
  madd.p u3, ex, ey
  mmul.p u2, ez, ez
  mmul.p u3, u3, u3
  madd.p u4, u0, u1
  msub.p u1, u1, u0
  msml.p u2, u2, k=2
  msub.p ee, u3, u4
  mneg.p eh, u4
  msub.p u2, u1, u2
  mmul.p ex, ee, u2
  mmul.p ey, u1, eh
  mmul.p ez, u2, u1
.endm

# Unified addition of the affine (ox, oy), forming 2d x y on the way
.macro ed_madd_ops
  mmul.p u0, ee, eh
  msub.p u1, ey, ex
  msub.p u2, oy, ox
  madd.p u3, ey, ex
  madd.p u4, oy, ox
  mmul.p u1, u1, u2
  mmul.p u2, ox, oy
  mmul.p u3, u3, u4
  cld.p u4, field=D2_M
  mmul.p u2, u2, u4
  mmul.p u0, u0, u2
  madd.p u4, ez, ez
  msub.p ee, u3, u1
  madd.p eh, u3, u1
  msub.p u2, u4, u0
  madd.p u4, u4, u0
  mmul.p ex, ee, u2
  mmul.p ey, u4, eh
  mmul.p ez, u2, u4
.endm

# Unified addition of the cached (cm, cp, ct, cz)
.macro ed_add_ops
  mmul.p u0, ee, eh
  msub.p u1, ey, ex
  madd.p u2, ey, ex
  mmul.p u1, u1, cm
  mmul.p u2, u2, cp
  mmul.p u0, u0, ct
  mmul.p u3, ez, cz
  msub.p ee, u2, u1
  madd.p eh, u2, u1
  msub.p u4, u3, u0
  madd.p u3, u3, u0
  mmul.p ex, ee, u4
  mmul.p ey, u3, eh
  mmul.p ez, u4, u3
.endm

# Cached form of the accumulator into four registers
.macro ed_cache_ops m, p, t, z
  mmul.p u0, ee, eh
  cld.p u1, field=D2_M
  msub.p {m}, ey, ex
  madd.p {p}, ey, ex
  mmul.p {t}, u0, u1
  madd.p {z}, ez, ez
.endm

# Accumulator from the affine (ox, oy)
.macro ed_from_affine
  copy.p ex, ox
  copy.p ey, oy
  cld.p ez, field=ONE_P
  copy.p ee, ox
  copy.p eh, oy
.endm

# Negation of the cached operand swaps Y - X and Y + X
.macro ed_cached_negate
  copy.p u0, cm
  copy.p cm, cp
  copy.p cp, u0
  mneg.p ct, ct
.endm

ed_dbl:
  ed_dbl_ops
  ret

ed_madd:
  ed_madd_ops
  ret

ed_add:
  ed_add_ops
  ret

# Negate the accumulator
ed_negate:
  mneg.p ex, ex
  mneg.p ee, ee
  ret

# Curve equation of the affine (ox, oy): u1 = y^2 - x^2 - 1 and u2 = d x^2 y^2
.macro ed_curve_ops
  mmul.p u0, ox, ox
  mmul.p u1, oy, oy
  cld.p u3, field=D_M
  mmul.p u2, u0, u1
  cld.p u4, field=ONE_P
  mmul.p u2, u2, u3
  msub.p u1, u1, u0
  msub.p u1, u1, u4
.endm

# Check the affine (ox, oy) against -x^2 + y^2 = 1 + d x^2 y^2, or fail NOT_ON_CURVE
ed_on_curve:
  ed_curve_ops
  cmp.p u1, u2
  br !eq, ed_on_curve_fail
  ret
ed_on_curve_fail:
  fail NOT_ON_CURVE

# Odd multiples P, 3P, 5P, 7P of the affine (ox, oy), cached into r16..r31
#
# Entry k takes r16 + k (Y - X), r20 + k (Y + X), r24 + k (2d T) and
# r28 + k (2 Z), so that r16+idx1 and its neighbours select one entry. P waits
# in r17 and r21 until 3P overwrites it.
ed_qtab:
  copy.p r17, ox
  copy.p r21, oy
  msub.p r16, oy, ox
  madd.p r20, oy, ox
  mmul.p u0, ox, oy
  cld.p u1, field=D2_M
  cld.p u2, field=ONE_P
  mmul.p r24, u0, u1
  madd.p r28, u2, u2

  # 2P as the cached operand
  ed_from_affine
  ed_dbl_ops
  ed_cache_ops cm, cp, ct, cz

  # 3P, 5P, 7P
  copy.p ex, r17
  copy.p ey, r21
  cld.p ez, field=ONE_P
  copy.p ee, r17
  copy.p eh, r21
  ed_add_ops
  ed_cache_ops r17, r21, r25, r29
  ed_add_ops
  ed_cache_ops r18, r22, r26, r30
  ed_add_ops
  ed_cache_ops r19, r23, r27, r31
  ret

# Joint digit loop: stream 0 against the G table, stream 1 against r16..r31
#
# The accumulator starts at the neutral element (0 : 1 : 1) with T = 0, and
# INF marks it as still neutral so that the leading doublings are skipped.
ed_ladder:
  seti.p ex, value=0
  cld.p ey, field=ONE_P
  cld.p ez, field=ONE_P
  seti.p ee, value=0
  cld.p eh, field=ONE_P
  setf inf=1
ed_ladder_digit:
  nextd stream=0
  br dend, ed_ladder_done
  br inf, ed_ladder_g
  call ed_dbl
ed_ladder_g:
  br dzero, ed_ladder_q
  cld.p ox, field=TAB_X+idx0
  cld.p oy, field=TAB_Y+idx0
  br !dsign, ed_ladder_gadd
  mneg.p ox, ox
ed_ladder_gadd:
  call ed_madd
  setf inf=0
ed_ladder_q:
  nextd stream=1
  br dzero, ed_ladder_digit
  copy.p cm, r16+idx1
  copy.p cp, r20+idx1
  copy.p ct, r24+idx1
  copy.p cz, r28+idx1
  br !dsign, ed_ladder_qadd
  ed_cached_negate
ed_ladder_qadd:
  call ed_add
  setf inf=0
  jmp ed_ladder_digit
ed_ladder_done:
  ret

# pacc = pbase^e over the 4-bit digits of stream 0, powers of pbase in r16..r31
#
# The first digit picks its power directly, later digits square four times and
# multiply unless the digit is zero.
ed_pow:
  cld.p r16, field=ONE_P
  copy.p r17, pbase
  mmul.p r18, r17, r17
  mmul.p r19, r18, r17
  mmul.p r20, r18, r18
  mmul.p r21, r20, r17
  mmul.p r22, r19, r19
  mmul.p r23, r22, r17
  mmul.p r24, r20, r20
  mmul.p r25, r24, r17
  mmul.p r26, r21, r21
  mmul.p r27, r26, r17
  mmul.p r28, r22, r22
  mmul.p r29, r28, r17
  mmul.p r30, r23, r23
  mmul.p r31, r30, r17
  nextd stream=0
  copy.p pacc, r16+idx0
ed_pow_window:
  nextd stream=0
  br dend, ed_pow_done
  mmul.p pacc, pacc, pacc
  mmul.p pacc, pacc, pacc
  mmul.p pacc, pacc, pacc
  mmul.p pacc, pacc, pacc
  br dzero, ed_pow_window
  mmul.p pacc, r16+idx0, pacc
  jmp ed_pow_window
ed_pow_done:
  ret

# Plain affine (ox, oy) of the accumulator, by Z^(p - 2)
ed_to_affine:
  cld.p u0, field=P
  seti.p u1, value=2
  sub.p u0, u0, u1
  fixed.p u0, stream=0, win=4
  copy.p pbase, ez
  call ed_pow
  seti.p u1, value=1
  mmul.p ox, ex, pacc
  mmul.p oy, ey, pacc
  mmul.p ox, ox, u1
  mmul.p oy, oy, u1
  ret

# Encoding of the accumulator into u0: plain y, plus 2^255 when x is odd
ed_encode:
  call ed_to_affine
  seti.p u1, value=0
  seti.p u2, value=1
  sub.p u3, u1, u2
  shr.p u3, u3
  add.p u3, u3, u2
  shr.p u4, ox
  add.p u4, u4, u4
  sub.p u4, ox, u4
  copy.p u0, oy
  br zero, ed_encode_done
  add.p u0, oy, u3
ed_encode_done:
  ret

# Split a 256-bit encoding: y = value mod 2^255 and sign = bit 255
#
# 2^255 is formed from the all-ones value over the four words of a 255-bit p.
.macro ed_split value, y, sign
  seti.p {sign}, value=0
  seti.p u1, value=1
  sub.p u2, {sign}, u1
  shr.p u2, u2
  add.p u2, u2, u1
  sub.p {y}, {value}, u2
  br !lt, ed_split_{@}_done
  copy.p {y}, {value}
  jmp ed_split_{@}_end
ed_split_{@}_done:
  copy.p {sign}, u1
ed_split_{@}_end:
.endm

# Zero flag set when the plain value is even
.macro ed_parity value
  shr.p u0, {value}
  add.p u0, u0, u0
  sub.p u0, {value}, u0
.endm

# From a plain y below p: Montgomery y, u = y^2 - 1, v = d y^2 + 1, w = u v^3
# and the powers b^1..b^7 of b = u v^7, with R^2 and d given in two registers
.macro ed_root_setup r2p, dm, y, u, v, w, one, b1, b2, b3, b4, b5, b6, b7
  mmul.p {y}, {y}, {r2p}
  mmul.p {u}, {y}, {y}
  mmul.p {v}, {u}, {dm}
  msub.p {u}, {u}, {one}
  madd.p {v}, {v}, {one}
  mmul.p {w}, {v}, {v}
  mmul.p {w}, {w}, {v}
  mmul.p {b1}, {w}, {w}
  mmul.p {b1}, {b1}, {v}
  mmul.p {b1}, {b1}, {u}
  mmul.p {w}, {w}, {u}
  mmul.p {b2}, {b1}, {b1}
  mmul.p {b3}, {b2}, {b1}
  mmul.p {b4}, {b2}, {b2}
  mmul.p {b5}, {b4}, {b1}
  mmul.p {b6}, {b3}, {b3}
  mmul.p {b7}, {b6}, {b1}
.endm

# Decode the 256-bit little-endian encoding in u0 into Montgomery (ox, oy)
#
# RFC 8032 section 5.1.3 with OpenSSL's departures: a y not below p is reduced,
# and x = 0 with the sign bit set decodes as x = 0. The sign waits in r8 and
# u, v and u v^3 in u1, u2 and u3 while the power runs.
ed_decode:
  ed_split u0, oy, r8
  cld.p u1, field=P
  sub.p u2, oy, u1
  br lt, ed_decode_reduced
  copy.p oy, u2
ed_decode_reduced:
  cld.p u4, field=R2_P
  seti.p u2, value=5
  sub.p u0, u1, u2
  shr.p u0, u0
  shr.p u0, u0
  shr.p u0, u0
  fixed.p u0, stream=0, win=4
  mmul.p oy, oy, u4

  # u = y^2 - 1 and v = d y^2 + 1
  mmul.p u1, oy, oy
  cld.p u2, field=D_M
  cld.p u4, field=ONE_P
  mmul.p u2, u2, u1
  msub.p u1, u1, u4
  madd.p u2, u2, u4

  # x = u v^3 (u v^7)^((p - 5) / 8)
  mmul.p u3, u2, u2
  mmul.p u3, u3, u2
  mmul.p u4, u3, u3
  mmul.p u4, u4, u2
  mmul.p pbase, u4, u1
  mmul.p u3, u3, u1
  call ed_pow
  mmul.p ox, pacc, u3

  # Accept v x^2 = u, or v x^2 = -u with x times sqrt(-1)
  mmul.p u4, ox, ox
  mmul.p u4, u4, u2
  cmp.p u4, u1
  br eq, ed_decode_root
  madd.p u4, u4, u1
  cmp.p u4, u4
  br !zero, ed_decode_fail
  cld.p u4, field=SQRTM1_M
  mmul.p ox, ox, u4

  # Match the parity of the plain x to the sign
ed_decode_root:
  seti.p u0, value=1
  mmul.p u0, ox, u0
  shr.p u4, u0
  add.p u4, u4, u4
  sub.p u4, u0, u4
  br zero, ed_decode_even
  cmp.p r8, r8
  br !zero, ed_decode_done
  mneg.p ox, ox
  ret
ed_decode_even:
  cmp.p r8, r8
  br zero, ed_decode_done
  mneg.p ox, ox
ed_decode_done:
  ret
ed_decode_fail:
  fail NOT_ON_CURVE
