# Complete point routines and constant-time scalar multiplication

# Registers of the complete routines
.reg x1 = r0
.reg y1 = r1
.reg z1 = r2
.reg x2 = r3
.reg y2 = r4
.reg z2 = r5
.reg t0 = r6
.reg t1 = r7
.reg t2 = r8
.reg t3 = r9
.reg t4 = r10
.reg t5 = r11
.reg t6 = r12
.reg t7 = r13
.reg zinv = r14
.reg zbase = r15

# Homogeneous formulas of Renes, Costello and Batina, in place on (x1, y1, z1)
#
# cdbl_ops doubles, cmadd_ops adds the affine (x2, y2) and cadd_ops adds the
# projective (x2, y2, z2). The operand is kept, t0..t7 are clobbered. Each
# form holds for every input pair, including equal points, opposite points and
# the point at infinity (0 : 1 : 0), except that cmadd_ops needs a finite
# operand.
.macro cdbl_ops cls
.if "{cls}" == "zero"
  mmul.p t0, y1, y1
  msml.p t1, t0, k=8
  mmul.p t2, y1, z1
  mmul.p t3, z1, z1
  cld.p t4, field=B3_M
  mmul.p t5, t4, t3
  mmul.p t6, t5, t1
  madd.p t7, t0, t5
  mmul.p z1, t2, t1
  msml.p t4, t5, k=2
  madd.p t3, t4, t5
  msub.p t1, t0, t3
  mmul.p t2, t1, t7
  madd.p t4, t6, t2
  mmul.p t5, x1, y1
  mmul.p t3, t1, t5
  msml.p x1, t3, k=2
  copy.p y1, t4
.endif
.if "{cls}" == "m3"
  mmul.p t0, x1, x1
  mmul.p t1, y1, y1
  mmul.p t2, z1, z1
  mmul.p t3, x1, y1
  msml.p t4, t3, k=2
  mmul.p t5, x1, z1
  msml.p t6, t5, k=2
  cld.p t7, field=B_M
  mmul.p t3, t7, t2
  msub.p t5, t3, t6
  msml.p t3, t5, k=2
  madd.p t5, t3, t5
  msub.p t3, t1, t5
  madd.p t5, t1, t5
  mmul.p t5, t3, t5
  mmul.p t3, t3, t4
  msml.p t4, t2, k=2
  madd.p t4, t2, t4
  mmul.p t2, t7, t6
  msub.p t6, t2, t4
  msub.p t7, t6, t0
  msml.p t2, t7, k=2
  madd.p t6, t7, t2
  msml.p t7, t0, k=2
  madd.p t2, t7, t0
  msub.p t7, t2, t4
  mmul.p t0, t7, t6
  madd.p t2, t5, t0
  mmul.p t4, y1, z1
  msml.p t7, t4, k=2
  mmul.p t0, t7, t6
  msub.p x1, t3, t0
  mmul.p t5, t7, t1
  msml.p z1, t5, k=4
  copy.p y1, t2
.endif
.if "{cls}" == "gen"
  mmul.p t0, x1, x1
  mmul.p t1, y1, y1
  mmul.p t2, z1, z1
  mmul.p t3, x1, y1
  msml.p t4, t3, k=2
  mmul.p t5, x1, z1
  msml.p t6, t5, k=2
  cld.p t7, field=A_M
  mmul.p t3, t7, t6
  cld.p t5, field=B3_M
  mmul.p x1, t5, t2
  madd.p t3, t3, x1
  msub.p x1, t1, t3
  madd.p t3, t1, t3
  mmul.p t3, x1, t3
  mmul.p t4, t4, x1
  mmul.p t5, t5, t6
  mmul.p t6, t7, t2
  msub.p t2, t0, t6
  mmul.p t2, t7, t2
  madd.p t7, t2, t5
  msml.p t2, t0, k=2
  madd.p t5, t2, t0
  madd.p t2, t5, t6
  mmul.p t0, t2, t7
  madd.p t5, t3, t0
  mmul.p t6, y1, z1
  msml.p t2, t6, k=2
  mmul.p t3, t2, t7
  msub.p x1, t4, t3
  mmul.p t0, t2, t1
  msml.p z1, t0, k=4
  copy.p y1, t5
.endif
.endm

.macro cmadd_ops cls
.if "{cls}" == "zero"
  mmul.p t0, x1, x2
  mmul.p t1, y1, y2
  madd.p t2, x2, y2
  madd.p t3, x1, y1
  mmul.p t4, t2, t3
  madd.p t5, t0, t1
  msub.p t6, t4, t5
  mmul.p t7, y2, z1
  madd.p t2, t7, y1
  mmul.p t3, x2, z1
  madd.p t5, t3, x1
  msml.p t4, t0, k=2
  madd.p t7, t4, t0
  cld.p t3, field=B3_M
  mmul.p t4, t3, z1
  madd.p t0, t1, t4
  msub.p t1, t1, t4
  mmul.p t4, t3, t5
  mmul.p t5, t2, t4
  mmul.p t3, t6, t1
  msub.p x1, t3, t5
  mmul.p t5, t4, t7
  mmul.p t3, t1, t0
  madd.p y1, t3, t5
  mmul.p t4, t7, t6
  mmul.p t1, t0, t2
  madd.p z1, t1, t4
.endif
.if "{cls}" == "m3"
  mmul.p t0, x1, x2
  mmul.p t1, y1, y2
  madd.p t2, x2, y2
  madd.p t3, x1, y1
  mmul.p t4, t2, t3
  madd.p t5, t0, t1
  msub.p t6, t4, t5
  mmul.p t7, y2, z1
  madd.p t2, t7, y1
  mmul.p t3, x2, z1
  madd.p t5, t3, x1
  cld.p t4, field=B_M
  mmul.p t7, t4, z1
  msub.p t3, t5, t7
  msml.p t7, t3, k=2
  madd.p t7, t3, t7
  msub.p t3, t1, t7
  madd.p t7, t1, t7
  mmul.p t1, t4, t5
  msml.p t5, z1, k=2
  madd.p t4, t5, z1
  msub.p t5, t1, t4
  msub.p t1, t5, t0
  msml.p t5, t1, k=2
  madd.p t1, t5, t1
  msml.p t5, t0, k=2
  madd.p t0, t5, t0
  msub.p t5, t0, t4
  mmul.p t0, t2, t1
  mmul.p t4, t5, t1
  mmul.p t1, t7, t3
  madd.p y1, t1, t4
  mmul.p t1, t6, t7
  msub.p x1, t1, t0
  mmul.p t4, t2, t3
  mmul.p t7, t6, t5
  madd.p z1, t4, t7
.endif
.if "{cls}" == "gen"
  mmul.p t0, x1, x2
  mmul.p t1, y1, y2
  madd.p t2, x2, y2
  madd.p t3, x1, y1
  mmul.p t4, t2, t3
  madd.p t5, t0, t1
  msub.p t6, t4, t5
  mmul.p t7, x2, z1
  madd.p t2, t7, x1
  mmul.p t3, y2, z1
  madd.p t5, t3, y1
  cld.p t4, field=A_M
  mmul.p t7, t4, t2
  cld.p t3, field=B3_M
  mmul.p x1, t3, z1
  madd.p t7, x1, t7
  msub.p y1, t1, t7
  madd.p t1, t1, t7
  mmul.p t7, y1, t1
  msml.p x1, t0, k=3
  mmul.p z1, t4, z1
  mmul.p t3, t3, t2
  madd.p t2, x1, z1
  msub.p t0, t0, z1
  mmul.p t0, t4, t0
  madd.p t4, t3, t0
  mmul.p t3, t2, t4
  madd.p t0, t7, t3
  mmul.p t3, t5, t4
  mmul.p t7, t6, y1
  msub.p x1, t7, t3
  mmul.p t4, t6, t2
  mmul.p t7, t5, t1
  madd.p z1, t7, t4
  copy.p y1, t0
.endif
.endm

.macro cadd_ops cls
.if "{cls}" == "zero"
  mmul.p t0, x1, x2
  mmul.p t1, y1, y2
  mmul.p t2, z1, z2
  madd.p t3, x1, y1
  madd.p t4, x2, y2
  mmul.p t5, t3, t4
  madd.p t6, t0, t1
  msub.p t7, t5, t6
  madd.p t3, y1, z1
  madd.p t4, y2, z2
  mmul.p t6, t3, t4
  madd.p t5, t1, t2
  msub.p t3, t6, t5
  madd.p t4, x1, z1
  madd.p t5, x2, z2
  mmul.p t6, t4, t5
  madd.p t4, t0, t2
  msub.p t5, t6, t4
  msml.p t4, t0, k=2
  madd.p t6, t4, t0
  cld.p t4, field=B3_M
  mmul.p t0, t4, t2
  madd.p t2, t1, t0
  msub.p t1, t1, t0
  mmul.p t0, t4, t5
  mmul.p t4, t3, t0
  mmul.p t5, t7, t1
  msub.p x1, t5, t4
  mmul.p t4, t0, t6
  mmul.p t5, t1, t2
  madd.p y1, t5, t4
  mmul.p t0, t6, t7
  mmul.p t1, t2, t3
  madd.p z1, t1, t0
.endif
.if "{cls}" == "m3"
  mmul.p t0, x1, x2
  mmul.p t1, y1, y2
  mmul.p t2, z1, z2
  madd.p t3, x1, y1
  madd.p t4, x2, y2
  mmul.p t5, t3, t4
  madd.p t6, t0, t1
  msub.p t7, t5, t6
  madd.p t3, y1, z1
  madd.p t4, y2, z2
  mmul.p t6, t3, t4
  madd.p t5, t1, t2
  msub.p t3, t6, t5
  madd.p t4, x1, z1
  madd.p t5, x2, z2
  mmul.p t6, t4, t5
  madd.p t4, t0, t2
  msub.p t5, t6, t4
  cld.p t4, field=B_M
  mmul.p t6, t4, t2
  msub.p t6, t5, t6
  msml.p y1, t6, k=2
  madd.p t6, t6, y1
  msub.p x1, t1, t6
  madd.p t1, t1, t6
  mmul.p t6, t4, t5
  msml.p t5, t2, k=2
  madd.p t4, t5, t2
  msub.p t5, t6, t4
  msub.p t2, t5, t0
  msml.p t6, t2, k=2
  madd.p t5, t6, t2
  msml.p t6, t0, k=2
  madd.p t2, t6, t0
  msub.p t0, t2, t4
  mmul.p t6, t3, t5
  mmul.p t2, t0, t5
  mmul.p t4, t1, x1
  madd.p y1, t4, t2
  mmul.p t5, t7, t1
  msub.p t4, t5, t6
  mmul.p t2, t3, x1
  mmul.p t1, t7, t0
  madd.p z1, t2, t1
  copy.p x1, t4
.endif
.if "{cls}" == "gen"
  mmul.p t0, x1, x2
  mmul.p t1, y1, y2
  mmul.p t2, z1, z2
  madd.p t3, x1, y1
  madd.p t4, x2, y2
  mmul.p t5, t3, t4
  madd.p t6, t0, t1
  msub.p t7, t5, t6
  madd.p t3, x1, z1
  madd.p t4, x2, z2
  mmul.p t6, t3, t4
  madd.p t5, t0, t2
  msub.p t3, t6, t5
  madd.p t4, y1, z1
  madd.p t6, y2, z2
  mmul.p t5, t4, t6
  madd.p t4, t1, t2
  msub.p t6, t5, t4
  cld.p t4, field=A_M
  mmul.p t5, t4, t3
  cld.p x1, field=B3_M
  mmul.p y1, x1, t2
  madd.p t5, y1, t5
  msub.p z1, t1, t5
  madd.p t1, t1, t5
  mmul.p t5, z1, t1
  msml.p y1, t0, k=3
  mmul.p t2, t4, t2
  mmul.p t3, x1, t3
  madd.p x1, y1, t2
  msub.p t2, t0, t2
  mmul.p t0, t4, t2
  madd.p t2, t3, t0
  mmul.p t4, x1, t2
  madd.p y1, t5, t4
  mmul.p t0, t6, t2
  mmul.p t3, t7, z1
  msub.p t4, t3, t0
  mmul.p t5, t7, x1
  mmul.p t2, t6, t1
  madd.p z1, t2, t5
  copy.p x1, t4
.endif
.endm

.macro complete_body cls
cdbl_{cls}:
  cdbl_ops {cls}
  ret
cmadd_{cls}:
  cmadd_ops {cls}
  ret
cadd_{cls}:
  cadd_ops {cls}
  ret
.endm

complete_body zero
complete_body m3
complete_body gen

# Sign of the digit just read, applied to y2 without a branch
.macro digit_sign
  mneg.p t0, y2
  sel.p y2, t0, y2, flag=dsign
.endm

# Entry of stream 0's index from the G table into affine (x2, y2)
#
# Every one of the 16 entries is read, and a select keeps the wanted one, so
# the fields read do not depend on the digit. Four scratch pairs rotate so
# that a CLD need not wait for the select of the entry before.
.macro gtab_select
  cld.p x2, field=TAB_X
  cld.p y2, field=TAB_Y
  gtab_entry 1, 2, r16, r17
  gtab_entry 2, 4, r18, r19
  gtab_entry 3, 6, r20, r21
  gtab_entry 4, 8, r22, r23
  gtab_entry 5, 10, r16, r17
  gtab_entry 6, 12, r18, r19
  gtab_entry 7, 14, r20, r21
  gtab_entry 8, 16, r22, r23
  gtab_entry 9, 18, r16, r17
  gtab_entry 10, 20, r18, r19
  gtab_entry 11, 22, r20, r21
  gtab_entry 12, 24, r22, r23
  gtab_entry 13, 26, r16, r17
  gtab_entry 14, 28, r18, r19
  gtab_entry 15, 30, r20, r21
.endm

.macro gtab_entry j, offset, sx, sy
  cld.p {sx}, field=TAB_X+{offset}
  cld.p {sy}, field=TAB_Y+{offset}
  sel.p x2, {sx}, x2, idx0={j}
  sel.p y2, {sy}, y2, idx0={j}
.endm

# k G over the regular width-5 stream 0, result in (x1, y1, z1)
#
# The first digit is positive and starts the accumulator at a random Z.
.macro gmul_body cls
gmul_{cls}:
  nextd stream=0
  gtab_select
  rnd.p z1
  mmul.p x1, x2, z1
  mmul.p y1, y2, z1
gmul_{cls}_digit:
  nextd stream=0
  br dend, gmul_{cls}_done
  gtab_select
  digit_sign
  call cdbl_{cls}
  call cdbl_{cls}
  call cdbl_{cls}
  call cdbl_{cls}
  call cdbl_{cls}
  call cmadd_{cls}
  jmp gmul_{cls}_digit
gmul_{cls}_done:
  ret
.endm

# Table Q, 3Q, 5Q, 7Q of the affine (x2, y2)
#
# Entry k, coordinate c sits in r16 + 4k + c, so all entries share their
# banks. 2Q waits in r19, r23 and r27 while the table is built.
.macro qtab_build cls
qtab_build_{cls}:
  copy.p r16, x2
  copy.p r17, y2
  cld.p r18, field=ONE_P
  copy.p x1, x2
  copy.p y1, y2
  cld.p z1, field=ONE_P
  call cdbl_{cls}
  copy.p r19, x1
  copy.p r23, y1
  copy.p r27, z1
  call cmadd_{cls}
  copy.p r20, x1
  copy.p r21, y1
  copy.p r22, z1
  copy.p x2, r19
  copy.p y2, r23
  copy.p z2, r27
  call cadd_{cls}
  copy.p r24, x1
  copy.p r25, y1
  copy.p r26, z1
  call cadd_{cls}
  copy.p r28, x1
  copy.p r29, y1
  copy.p r30, z1
  ret
.endm

# Entry of stream 0's index from the Q table into (x2, y2, z2)
.macro qtab_select
  copy.p x2, r16
  copy.p y2, r17
  copy.p z2, r18
  qtab_entry 1, r20, r21, r22
  qtab_entry 2, r24, r25, r26
  qtab_entry 3, r28, r29, r30
.endm

.macro qtab_entry j, ex, ey, ez
  sel.p x2, {ex}, x2, idx0={j}
  sel.p y2, {ey}, y2, idx0={j}
  sel.p z2, {ez}, z2, idx0={j}
.endm

# d Q over the regular width-3 stream 0 and the Q table, result in (x1, y1, z1)
.macro qmul_body cls
qmul_{cls}:
  nextd stream=0
  qtab_select
  rnd.p t0
  mmul.p x1, x2, t0
  mmul.p y1, y2, t0
  mmul.p z1, z2, t0
qmul_{cls}_digit:
  nextd stream=0
  br dend, qmul_{cls}_done
  qtab_select
  digit_sign
  call cdbl_{cls}
  call cdbl_{cls}
  call cdbl_{cls}
  call cadd_{cls}
  jmp qmul_{cls}_digit
qmul_{cls}_done:
  ret
.endm

gmul_body zero
gmul_body m3
gmul_body gen
qtab_build zero
qtab_build m3
qtab_build gen
qmul_body zero
qmul_body m3
qmul_body gen

# Dispatch by a-class
gmul_any:
  brx aclass_zero, gmul_zero
  brx aclass_m3, gmul_m3
  jmp gmul_gen
qtab_build_any:
  brx aclass_zero, qtab_build_zero
  brx aclass_m3, qtab_build_m3
  jmp qtab_build_gen
qmul_any:
  brx aclass_zero, qmul_zero
  brx aclass_m3, qmul_m3
  jmp qmul_gen

# Plain affine x of (x1, y1, z1) into t2 and y into t3
#
# A zero z1 gives zero coordinates, because the Fermat inverse of zero is zero.
projective_x:
  copy.p zbase, z1
  call inv_p
  seti.p t0, value=1
  mmul.p t1, zinv, t0
  mmul.p t2, x1, t1
  ret
projective_xy:
  call projective_x
  mmul.p t3, y1, t1
  ret

# Load peer point operand 0 into Montgomery (x2, y2) and check it
#
# The group-order record is read while the loads run and doubled by an ADD,
# whose CARRY is the only flag that the curve compare leaves alone. CARRY is
# set on return exactly when the order is not certainly n.
peer_load:
  load.p r16, opnd=0, part=hi
  load.p r17, opnd=0, part=lo
  cld.p r19, field=ORDER
  cmpm.p r16
  br !lt, peer_range
  cmpm.p r17
  br !lt, peer_range
  add.p r19, r19, r19
  cld.p r18, field=R2_P
  mmul.p x2, r16, r18
  mmul.p y2, r17, r18
  mmul.p t0, x2, x2
  mmul.p t1, y2, y2
  cld.p t2, field=B_M
  mmul.p t0, t0, x2
  brx aclass_zero, peer_load_no_a
  cld.p t3, field=A_M
  mmul.p t3, t3, x2
  madd.p t0, t0, t3
peer_load_no_a:
  madd.p t0, t0, t2
  cmp.p t0, t1
  br !eq, peer_off_curve
  ret
peer_range:
  fail RANGE
peer_off_curve:
  fail NOT_ON_CURVE
