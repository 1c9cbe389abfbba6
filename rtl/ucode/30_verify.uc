# ECDSA verification

.entry VERIFY, verify

.reg digest = r8
.reg s_raw = r16
.reg e = r10
.reg r_sig = r11
.reg qx = r12
.reg qy = r13
.reg exponent = r5
.reg winv = r14

verify:
  load.n r_sig, opnd=1, part=hi, kind=sig
  load.n s_raw, opnd=1, part=lo, kind=sig
  load.n digest, opnd=2, kind=digest
  load.p qx, opnd=0, part=hi
  load.p qy, opnd=0, part=lo
  range.n r_sig
  range.n s_raw
  digest.n e, digest
  cmpm.p qx
  br !lt, verify_range
  cmpm.p qy
  br !lt, verify_range

  # Convert Q and build s^1..s^15 in r17..r31 side by side
  cld.n r6, field=R2_N
  cld.p r7, field=R2_P
  mmul.n r17, s_raw, r6
  mmul.p bx, qx, r7
  mmul.p by, qy, r7
  mmul.n r18, r17, r17
  mmul.p t0, bx, bx
  cld.n exponent, field=N
  mmul.n r19, r18, r17
  mmul.p t1, by, by
  mmul.n r20, r18, r18
  mmul.p t0, t0, bx
  seti.n ebase, value=2
  mmul.n r21, r20, r17
  cld.p t2, field=B_M
  mmul.n r22, r19, r19
  cld.p t3, field=A_M
  mmul.n r23, r22, r17
  mmul.p t3, t3, bx
  sub.n exponent, exponent, ebase
  mmul.n r24, r20, r20
  madd.p t0, t0, t2
  mmul.n r25, r24, r17
  madd.p t0, t0, t3
  mmul.n r26, r21, r21
  fixed.n exponent, stream=0, win=4
  mmul.n r27, r26, r17
  mmul.n r28, r22, r22
  mmul.n r29, r28, r17
  mmul.n r30, r23, r23
  mmul.n r31, r30, r17
  cmp.p t0, t1
  br !eq, verify_off_curve

  # Invert s by fixed 4-bit windows of n - 2
  nextd stream=0
  br dzero, verify_top_zero
  copy.n winv, r16+idx0
  jmp verify_window
verify_top_zero:
  cld.n winv, field=ONE_N
verify_window:
  nextd stream=0
  br dend, verify_inverted
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  mmul.n winv, winv, winv
  br dzero, verify_window
  mmul.n winv, r16+idx0, winv
  jmp verify_window

  # Recode u1 = e w and u2 = r w
verify_inverted:
  mmul.n e, e, winv
  mmul.n r_sig, r_sig, winv
  wnaf.n e, stream=0, win=6
  wnaf.n r_sig, stream=1, win=4
  call qtab_any
  call ladder_any

  # Compare X with r Z^2, then with (r + n) Z^2
  br inf, verify_invalid
  load.p r6, opnd=1, part=hi, kind=sig
  mmul.p r7, az, az
  cld.p r8, field=R2_P
  cmpm.p r6
  br !lt, verify_invalid
  mmul.p r9, r6, r8
  mmul.p r9, r9, r7
  cmp.p ax, r9
  br eq, verify_valid
  cld.p r10, field=P_MINUS_N
  sub.p r11, r6, r10
  br !lt, verify_invalid
  cld.p r10, field=N
  add.p r11, r6, r10
  mmul.p r11, r11, r8
  mmul.p r11, r11, r7
  cmp.p ax, r11
  br !eq, verify_invalid
verify_valid:
  end
verify_invalid:
  fail SIG_INVALID
verify_range:
  fail RANGE
verify_off_curve:
  fail NOT_ON_CURVE
