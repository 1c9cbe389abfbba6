# Point and exponent routines

# Shared registers
.reg ax = r0
.reg ay = r1
.reg az = r2
.reg bx = r3
.reg by = r4
.reg bz = r5
.reg t0 = r6
.reg t1 = r7
.reg t2 = r8
.reg t3 = r9
.reg t4 = r10
.reg t5 = r11
.reg t6 = r12
.reg t7 = r13
.reg eacc = r14
.reg ebase = r15

# Jacobian doubling in place on (ax, ay, az)
.macro dbl_ops cls
.if "{cls}" == "zero"
  mmul.p t0, ax, ax
  mmul.p t1, ay, ay
  mmul.p t2, ay, az
  mmul.p t3, t1, t1
  madd.p t4, ax, t1
  msml.p t5, t0, k=3
  mmul.p t4, t4, t4
  mmul.p t6, t5, t5
  msml.p az, t2, k=2
  msub.p t4, t4, t0
  msub.p t4, t4, t3
  msml.p t4, t4, k=2
  msml.p t7, t4, k=2
  msub.p ax, t6, t7
  msub.p t0, t4, ax
  mmul.p t0, t5, t0
  msml.p t3, t3, k=8
  msub.p ay, t0, t3
.endif
.if "{cls}" == "m3"
  mmul.p t0, az, az
  mmul.p t1, ay, ay
  madd.p t5, ay, az
  mmul.p t2, ax, t1
  msub.p t3, ax, t0
  madd.p t4, ax, t0
  mmul.p t5, t5, t5
  mmul.p t3, t3, t4
  msub.p t5, t5, t1
  msml.p t7, t2, k=8
  msml.p t3, t3, k=3
  msub.p az, t5, t0
  mmul.p t6, t3, t3
  mmul.p t1, t1, t1
  msub.p ax, t6, t7
  msml.p t2, t2, k=4
  msub.p t2, t2, ax
  mmul.p t2, t3, t2
  msml.p t1, t1, k=8
  msub.p ay, t2, t1
.endif
.if "{cls}" == "gen"
  mmul.p t0, ax, ax
  mmul.p t1, ay, ay
  mmul.p t2, az, az
  cld.p t6, field=A_M
  mmul.p t3, t1, t1
  madd.p t4, ax, t1
  mmul.p t5, t2, t2
  madd.p t7, ay, az
  mmul.p t4, t4, t4
  mmul.p t5, t5, t6
  mmul.p t7, t7, t7
  msub.p t4, t4, t0
  msml.p t0, t0, k=3
  msub.p t7, t7, t1
  madd.p t5, t5, t0
  msub.p t4, t4, t3
  msub.p az, t7, t2
  msml.p t4, t4, k=2
  mmul.p t6, t5, t5
  msml.p t7, t4, k=2
  msub.p ax, t6, t7
  msub.p t4, t4, ax
  mmul.p t4, t5, t4
  msml.p t3, t3, k=8
  msub.p ay, t4, t3
.endif
.endm

.macro dbl_body cls
dbl_{cls}:
  dbl_ops {cls}
  ret
.endm

# Mixed addition (ax, ay, az) += (bx, by): differences, then the sum
.macro madd_head
  mmul.p t0, az, az
  mmul.p t1, bx, t0
  mmul.p t2, az, t0
  msub.p t1, t1, ax
  mmul.p t2, by, t2
  msub.p t2, t2, ay
.endm

.macro madd_sum
  mmul.p t3, t1, t1
  mmul.p az, az, t1
  mmul.p t6, t2, t2
  mmul.p t4, t1, t3
  mmul.p t5, ax, t3
  msub.p t6, t6, t4
  mmul.p t4, ay, t4
  msml.p t7, t5, k=2
  msub.p ax, t6, t7
  msub.p t5, t5, ax
  mmul.p t5, t2, t5
  msub.p ay, t5, t4
.endm

# P = Q falls into doubling
.macro madd_body cls
madd_{cls}:
  madd_head
  cmp.p t1, t1
  br !zero, madd_{cls}_sum
  cmp.p t2, t2
  br zero, dbl_{cls}
  setf inf=1
  ret
madd_{cls}_sum:
  madd_sum
  ret
.endm

# Jacobian addition (ax, ay, az) += (bx, by, bz): differences, then the sum
.macro jadd_head
  mmul.p t0, az, az
  mmul.p t1, bz, bz
  mmul.p t5, az, t0
  mmul.p t2, ax, t1
  mmul.p t4, bz, t1
  mmul.p t3, bx, t0
  mmul.p t5, by, t5
  mmul.p t4, ay, t4
  msub.p t3, t3, t2
  msub.p t5, t5, t4
.endm

.macro jadd_sum
  mmul.p t0, t3, t3
  mmul.p t1, az, bz
  mmul.p t7, t5, t5
  mmul.p t6, t3, t0
  mmul.p t2, t2, t0
  mmul.p az, t1, t3
  msub.p t7, t7, t6
  mmul.p t4, t4, t6
  msml.p t0, t2, k=2
  msub.p ax, t7, t0
  msub.p t2, t2, ax
  mmul.p t2, t5, t2
  msub.p ay, t2, t4
.endm

.macro jadd_body cls
jadd_{cls}:
  jadd_head
  cmp.p t3, t3
  br !zero, jadd_{cls}_sum
  cmp.p t5, t5
  br zero, dbl_{cls}
  setf inf=1
  ret
jadd_{cls}_sum:
  jadd_sum
  ret
.endm

# Digit loop over stream 0 (G table) and stream 1 (r16..r27 table)
.macro ladder_body cls
ladder_{cls}:
  setf inf=1
ladder_{cls}_digit:
  nextd stream=0
  br dend, ladder_{cls}_done
  br inf, ladder_{cls}_g
  call dbl_{cls}
ladder_{cls}_g:
  br dzero, ladder_{cls}_q
  cld.p bx, field=TAB_X+idx0
  cld.p by, field=TAB_Y+idx0
  br !dsign, ladder_{cls}_gpos
  mneg.p by, by
ladder_{cls}_gpos:
  br !inf, ladder_{cls}_gadd
  copy.p ax, bx
  copy.p ay, by
  cld.p az, field=ONE_P
  setf inf=0
  jmp ladder_{cls}_q
ladder_{cls}_gadd:
  call madd_{cls}
ladder_{cls}_q:
  nextd stream=1
  br dzero, ladder_{cls}_digit
  copy.p bx, r16+idx1
  copy.p by, r20+idx1
  copy.p bz, r24+idx1
  br !dsign, ladder_{cls}_qpos
  mneg.p by, by
ladder_{cls}_qpos:
  br !inf, ladder_{cls}_qadd
  copy.p ax, bx
  copy.p ay, by
  copy.p az, bz
  setf inf=0
  jmp ladder_{cls}_digit
ladder_{cls}_qadd:
  call jadd_{cls}
  jmp ladder_{cls}_digit
ladder_{cls}_done:
  ret
.endm

dbl_body zero
dbl_body m3
dbl_body gen
madd_body zero
madd_body m3
madd_body gen
jadd_body zero
jadd_body m3
jadd_body gen
ladder_body zero
ladder_body m3
ladder_body gen

# Dispatch by a-class
dbl_any:
  brx aclass_zero, dbl_zero
  brx aclass_m3, dbl_m3
  jmp dbl_gen
madd_any:
  brx aclass_zero, madd_zero
  brx aclass_m3, madd_m3
  jmp madd_gen
jadd_any:
  brx aclass_zero, jadd_zero
  brx aclass_m3, jadd_m3
  jmp jadd_gen
ladder_any:
  brx aclass_zero, ladder_zero
  brx aclass_m3, ladder_m3
  jmp ladder_gen

# Raw point commands take points of any order. Their accumulator is at
# infinity exactly when INF is set, and then az is zero, so that a table point
# at infinity keeps a zero Z. These routines pick the a-class form per call,
# because raw commands are not on the verification path.
dbl_raw:
  br inf, dbl_raw_done
  call dbl_any
  jmp point_raw_settle
dbl_raw_done:
  ret

madd_raw:
  br !inf, madd_raw_add
  copy.p ax, bx
  copy.p ay, by
  cld.p az, field=ONE_P
  setf inf=0
  ret
madd_raw_add:
  call madd_any
  jmp point_raw_settle

# A Jacobian operand with zero Z is at infinity and leaves the sum unchanged
jadd_raw:
  cmp.p bz, bz
  br zero, jadd_raw_done
  br !inf, jadd_raw_add
  copy.p ax, bx
  copy.p ay, by
  copy.p az, bz
  setf inf=0
jadd_raw_done:
  ret
jadd_raw_add:
  call jadd_any
  jmp point_raw_settle

# Set INF for a zero Z, and clear Z for INF
point_raw_settle:
  br inf, point_raw_settle_clear
  cmp.p az, az
  br !zero, point_raw_settle_done
  setf inf=1
point_raw_settle_clear:
  seti.p az, value=0
point_raw_settle_done:
  ret

# Odd multiples of affine (bx, by) into r16..r27, any of them possibly at infinity
qtab_raw:
  copy.p ax, bx
  copy.p ay, by
  cld.p az, field=ONE_P
  copy.p r16, bx
  copy.p r20, by
  cld.p r24, field=ONE_P
  setf inf=0
  call dbl_raw
  copy.p r28, ax
  copy.p r29, ay
  copy.p r30, az
  call madd_raw
  copy.p r17, ax
  copy.p r21, ay
  copy.p r25, az
  copy.p bx, r28
  copy.p by, r29
  copy.p bz, r30
  call jadd_raw
  copy.p r18, ax
  copy.p r22, ay
  copy.p r26, az
  call jadd_raw
  copy.p r19, ax
  copy.p r23, ay
  copy.p r27, az
  ret

# Digit loop of the raw commands, as ladder_CLASS
ladder_raw:
  setf inf=1
ladder_raw_digit:
  nextd stream=0
  br dend, ladder_raw_done
  call dbl_raw
  br dzero, ladder_raw_q
  cld.p bx, field=TAB_X+idx0
  cld.p by, field=TAB_Y+idx0
  br !dsign, ladder_raw_gpos
  mneg.p by, by
ladder_raw_gpos:
  call madd_raw
ladder_raw_q:
  nextd stream=1
  br dzero, ladder_raw_digit
  copy.p bx, r16+idx1
  copy.p by, r20+idx1
  copy.p bz, r24+idx1
  br !dsign, ladder_raw_qpos
  mneg.p by, by
ladder_raw_qpos:
  call jadd_raw
  jmp ladder_raw_digit
ladder_raw_done:
  ret

# Square and multiply over stream 0, eacc = eacc^(2^k) * ebase^digits
.macro exp_body m
exp_{m}:
  nextd stream=0
  br dend, exp_{m}_done
  mmul.{m} eacc, eacc, eacc
  br dzero, exp_{m}
  mmul.{m} eacc, eacc, ebase
  jmp exp_{m}
exp_{m}_done:
  ret

# Fermat inversion, eacc = ebase^(m-2)
inv_{m}:
.if "{m}" == "p"
  cld.{m} t7, field=P
.else
  cld.{m} t7, field=N
.endif
  seti.{m} t6, value=2
  sub.{m} t7, t7, t6
  fixed.{m} t7, stream=0, win=1
.if "{m}" == "p"
  cld.{m} eacc, field=ONE_P
.else
  cld.{m} eacc, field=ONE_N
.endif
  jmp exp_{m}
.endm

exp_body p
exp_body n

# Affine conversion of (ax, ay, az) into plain (ax, ay)
to_affine:
  br inf, to_affine_infinity
  cmp.p az, az
  br zero, to_affine_infinity
  copy.p ebase, az
  call inv_p
  mmul.p t0, eacc, eacc
  seti.p t2, value=1
  mmul.p t1, t0, eacc
  mmul.p ax, ax, t0
  mmul.p ay, ay, t1
  mmul.p ax, ax, t2
  mmul.p ay, ay, t2
  ret
to_affine_infinity:
  fail INFINITY

# Curve equation on Montgomery (bx, by): diff = x^3 + a x + b - y^2
.macro curve_ops cls, diff
  mmul.p t0, bx, bx
  mmul.p t1, by, by
  cld.p t2, field=B_M
  mmul.p t0, t0, bx
.if "{cls}" != "zero"
  cld.p t3, field=A_M
  mmul.p t3, t3, bx
  madd.p t0, t0, t3
.endif
  madd.p t0, t0, t2
  msub.p {diff}, t0, t1
.endm

on_curve:
  brx aclass_zero, on_curve_zero
  curve_ops gen, t0
  jmp on_curve_compare
on_curve_zero:
  curve_ops zero, t0
on_curve_compare:
  cmp.p t0, t0
  br !zero, on_curve_fail
  ret
on_curve_fail:
  fail NOT_ON_CURVE
