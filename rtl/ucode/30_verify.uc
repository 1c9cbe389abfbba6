# ECDSA verification

.entry VERIFY, verify, forms=W

.reg digest = r8
.reg e = r10
.reg r_sig = r11
.reg qx = r12
.reg qy = r13
.reg exponent = r5
.reg winv = r14
.reg curve_diff = r15

verify:
  load.n r_sig, opnd=1, part=hi, kind=sig
  load.n winv, opnd=1, part=lo, kind=sig
  load.p qx, opnd=0, part=hi
  load.p qy, opnd=0, part=lo
  range.n r_sig
  range.n winv
  cmpm.p qx
  br !lt, verify_range
  cmpm.p qy
  br !lt, verify_range
  cld.n exponent, field=N
  seti.n t0, value=2
  sub.n exponent, exponent, t0
  fixed.n exponent, stream=0, win=3
  brx aclass_zero, verify_zero
  brx aclass_m3, verify_m3
  jmp verify_gen

# First windows of the inversion of s, woven with the Q table
#
# The inversion works on r14 and s^0..s^7 in r24..r31 (Montgomery form), the
# Q table on r0..r13, r15 and r16..r23, so the two chains share no register.
# Thirteen 3-bit windows cover 39 bits, below the 160 bits of the smallest n,
# so these windows need no end test. s^0 is one, which makes a zero digit an
# ordinary product here.
.macro verify_body cls
verify_{cls}:
.weave
  cld.n r24, field=R2_N
  mmul.n r25, winv, r24
  cld.n r24, field=ONE_N
  mmul.n r26, r25, r25
  mmul.n r27, r26, r25
  mmul.n r28, r26, r26
  mmul.n r29, r28, r25
  mmul.n r30, r27, r27
  mmul.n r31, r30, r25
  nextd stream=0
  copy.n winv, r24+idx0
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
  verify_window_ops
.with
  # Convert and check Q, keep it in r16 and r20
  cld.p t1, field=R2_P
  mmul.p bx, qx, t1
  mmul.p by, qy, t1
  copy.p r16, bx
  copy.p r20, by
  curve_ops {cls}, curve_diff

  # 2Q in r18, r22, r19
  copy.p ax, bx
  copy.p ay, by
  cld.p az, field=ONE_P
  dbl_ops {cls}
  copy.p r18, ax
  copy.p r22, ay
  copy.p r19, az

  # 3Q in r17, r21, r23
  madd_head
  madd_sum
  copy.p r17, ax
  copy.p r21, ay
  copy.p r23, az

  # 5Q in r18, r22, r19, then 7Q in (ax, ay, az)
  copy.p bx, r18
  copy.p by, r22
  copy.p bz, r19
  jadd_head
  jadd_sum
  copy.p r18, ax
  copy.p r22, ay
  copy.p r19, az
  jadd_head
  jadd_sum
.endweave
  cmp.p curve_diff, curve_diff
  br !zero, verify_off_curve
  jmp verify_window
.endm

.macro verify_window_ops
  nextd stream=0
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  mmul.n winv, r24+idx0, winv
.endm

verify_body zero
verify_body m3
verify_body gen

  # Remaining windows of the inversion
verify_window:
  nextd stream=0
  br dend, verify_inverted
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  br dzero, verify_window
  mmul.n winv, r24+idx0, winv
  jmp verify_window

  # Recode u1 = e w and u2 = r w, move the Q table into r16..r27
verify_inverted:
  load.n r_sig, opnd=1, part=hi, kind=sig
  load.n digest, opnd=2, kind=digest
  digest.n e, digest
  mmul.n r_sig, r_sig, winv
  mmul.n e, e, winv
  wnaf.n e, stream=0, win=6
  wnaf.n r_sig, stream=1, win=4
  cmp.p az, az
  copy.p r25, r23
  copy.p r26, r19
  copy.p r19, ax
  copy.p r23, ay
  copy.p r27, az
  cld.p r24, field=ONE_P
  br zero, verify_raw_table
  call ladder_any

  # Compare X with r Z^2, then with (r + n) Z^2
verify_result:
  br inf, verify_invalid
  load.p r6, opnd=1, part=hi, kind=sig
  mmul.p r7, az, az
  cmp.p az, az
  cld.p r8, field=R2_P
  br zero, verify_raw
  cmpm.p r6
  br !lt, verify_invalid
  mmul.p r9, r6, r8
  mmul.p r9, r9, r7
  cmp.p ax, r9
  br eq, verify_valid
  cld.p r10, field=P_MINUS_N
  sub.p r11, r6, r10
  br !lt, verify_invalid
  cld.p r12, field=N
  add.p r11, r6, r12
  mmul.p r13, r11, r8
  mmul.p r13, r13, r7
  cmp.p ax, r13
  br eq, verify_valid
  sub.p r13, r11, r10
  br lt, verify_reduce
  fail SIG_INVALID
verify_valid:
  end

  # Reduce the affine x mod n bit by bit when r + 2n < p
  #
  # Only a curve with p > 2n gets here, so n has no more words than p and r,
  # kept in r31 through the inversion, fits n's words.
verify_reduce:
  copy.p r31, r6
  call to_affine
  fixed.p ax, stream=0, win=1
  seti.n r12, value=0
  seti.n r13, value=1
verify_reduce_bit:
  nextd stream=0
  br dend, verify_reduce_done
  msml.n r12, r12, k=2
  br dzero, verify_reduce_bit
  madd.n r12, r12, r13
  jmp verify_reduce_bit
verify_reduce_done:
  cmp.n r12, r31
  br !eq, verify_invalid
  end

  # Run the ladder again on the raw routines when a point at infinity was missed
  #
  # The fast table and ladder never set INF for a doubling of a point with
  # y = 0, but its Z is zero and stays zero through every later doubling and
  # addition. A zero Z of 7Q or of the result is therefore the only sign, and
  # it costs the fast path two compares.
verify_raw:
  load.n r_sig, opnd=1, part=hi, kind=sig
  load.n digest, opnd=2, kind=digest
  digest.n e, digest
  mmul.n r_sig, r_sig, winv
  mmul.n e, e, winv
  wnaf.n e, stream=0, win=6
  wnaf.n r_sig, stream=1, win=4
verify_raw_table:
  load.p qx, opnd=0, part=hi
  load.p qy, opnd=0, part=lo
  cld.p t1, field=R2_P
  mmul.p bx, qx, t1
  mmul.p by, qy, t1
  call qtab_raw
  call ladder_raw
  jmp verify_result
verify_invalid:
  fail SIG_INVALID
verify_range:
  fail RANGE
verify_off_curve:
  fail NOT_ON_CURVE
