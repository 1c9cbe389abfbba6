# Ed25519 verification

.entry ED_VERIFY, ed_verify, forms=EDDSA

.reg s_sig = r0
.reg k_sig = r1
.reg digest_high = r2
.reg n_raw_ed = r3
.reg n_scaled = r4
.reg a_raw = r14
.reg r_raw = r15

# The loads name p, whose 32-byte elements give the lengths 32, 64 and 64
ed_verify:
  load.p a_raw, opnd=0, kind=raw, le=1, exact=1
  load.p s_sig, opnd=1, part=lo, kind=sig, le=1, exact=1
  load.p k_sig, opnd=2, part=hi, le=1, exact=1
  load.p digest_high, opnd=2, part=lo, le=1, exact=1
  cmpm.n s_sig
  br !lt, ed_verify_invalid

  # Scale n by the largest power of two that keeps it within nw words
  cld.n n_raw_ed, field=N
  copy.n n_scaled, n_raw_ed
ed_verify_scale:
  add.n u0, n_scaled, n_scaled
  br carry, ed_verify_reduce
  copy.n n_scaled, u0
  jmp ed_verify_scale

  # Reduce both digest halves by the scaled multiples of n
ed_verify_reduce:
  sub.n u0, k_sig, n_scaled
  br lt, ed_verify_reduce_high
  copy.n k_sig, u0
ed_verify_reduce_high:
  sub.n u0, digest_high, n_scaled
  br lt, ed_verify_reduce_next
  copy.n digest_high, u0
ed_verify_reduce_next:
  cmp.n n_scaled, n_raw_ed
  br eq, ed_verify_combine
  shr.n n_scaled, n_scaled
  jmp ed_verify_reduce

  # k = high R + low mod n, with R = 2^(64 nw) from the product by R^2
ed_verify_combine:
  cld.n u0, field=R2_N
  mmul.n digest_high, digest_high, u0
  madd.n k_sig, k_sig, digest_high

# Both square roots run in step, A's in the low registers and R's in the high
# ones, each with u, v, u v^3 and the powers of u v^7 in r17..r23 or r25..r31.
# r16 and r24 hold one for the digit zero. S is loaded again for the ladder.
.reg sign_a = r0
.reg y_a = r2
.reg u_a = r3
.reg v_a = r4
.reg w_a = r5
.reg root_a = r6
.reg sign_r = r7
.reg y_r = r8
.reg u_r = r10
.reg v_r = r11
.reg w_r = r12
.reg root_r = r13

  # Split A and R, reduce A's y, and send an R with y not below p aside
  load.p r_raw, opnd=1, part=hi, kind=raw, le=1, exact=1
  ed_split a_raw, y_a, sign_a
  ed_split r_raw, y_r, sign_r
  cld.p u0, field=P
  sub.p u1, y_a, u0
  br lt, ed_verify_a_reduced
  copy.p y_a, u1
ed_verify_a_reduced:
  cmp.p y_r, u0
  br !lt, ed_verify_r_range

  # Exponent (p - 5) / 8 in 3-bit windows
  seti.p u1, value=5
  sub.p u0, u0, u1
  shr.p u0, u0
  shr.p u0, u0
  shr.p u0, u0
  fixed.p u0, stream=0, win=3

  # u = y^2 - 1, v = d y^2 + 1, u v^3 and the powers of u v^7
  cld.p r14, field=R2_P
  cld.p r15, field=D_M
  cld.p r16, field=ONE_P
  cld.p r24, field=ONE_P
.weave
  ed_root_setup r14, r15, y_a, u_a, v_a, w_a, r16, r17, r18, r19, r20, r21, r22, r23
.with
  ed_root_setup r14, r15, y_r, u_r, v_r, w_r, r24, r25, r26, r27, r28, r29, r30, r31
.endweave

  # (u v^7)^((p - 5) / 8) for both, the first digit picking its power
  nextd stream=0
  copy.p root_a, r16+idx0
  copy.p root_r, r24+idx0
ed_verify_root_window:
  nextd stream=0
  br dend, ed_verify_root_done
  mmul.p root_a, root_a, root_a
  mmul.p root_r, root_r, root_r
  mmul.p root_a, root_a, root_a
  mmul.p root_r, root_r, root_r
  mmul.p root_a, root_a, root_a
  mmul.p root_r, root_r, root_r
  br dzero, ed_verify_root_window
  mmul.p root_a, r16+idx0, root_a
  mmul.p root_r, r24+idx0, root_r
  jmp ed_verify_root_window

  # x = u v^3 (u v^7)^((p - 5) / 8), and v x^2 for the checks
ed_verify_root_done:
  mmul.p root_a, root_a, w_a
  mmul.p root_r, root_r, w_r
  mmul.p r14, root_a, root_a
  mmul.p r15, root_r, root_r
  mmul.p r14, r14, v_a
  mmul.p r15, r15, v_r

  # A decodes when v x^2 = u, or v x^2 = -u with x times sqrt(-1)
  cmp.p r14, u_a
  br eq, ed_verify_a_root
  madd.p r14, r14, u_a
  cmp.p r14, r14
  br !zero, ed_verify_off_curve
  cld.p r14, field=SQRTM1_M
  mmul.p root_a, root_a, r14

  # R must decode too, or the encodings cannot match
ed_verify_a_root:
  cmp.p r15, u_r
  br eq, ed_verify_r_root
  madd.p r15, r15, u_r
  cmp.p r15, r15
  br !zero, ed_verify_invalid
  cld.p r15, field=SQRTM1_M
  mmul.p root_r, root_r, r15

  # Match the parity of the plain x to each sign
ed_verify_r_root:
  seti.p u0, value=1
  mmul.p r14, root_a, u0
  mmul.p r15, root_r, u0
  ed_parity r14
  br zero, ed_verify_a_even
  cmp.p sign_a, sign_a
  br !zero, ed_verify_a_signed
  mneg.p root_a, root_a
  jmp ed_verify_a_signed
ed_verify_a_even:
  cmp.p sign_a, sign_a
  br zero, ed_verify_a_signed
  mneg.p root_a, root_a

  # x = 0 with the sign bit has no encoding, so such an R never matches
ed_verify_a_signed:
  ed_parity r15
  br zero, ed_verify_r_even
  cmp.p sign_r, sign_r
  br !zero, ed_verify_r_signed
  mneg.p root_r, root_r
  jmp ed_verify_r_signed
ed_verify_r_even:
  cmp.p sign_r, sign_r
  br zero, ed_verify_r_signed
  cmp.p root_r, root_r
  br zero, ed_verify_invalid
  mneg.p root_r, root_r

  # Keep R in r14 and r15, negate A and build its table
ed_verify_r_signed:
  copy.p r14, root_r
  copy.p r15, y_r
  mneg.p ox, root_a
  copy.p oy, y_a
  load.p s_sig, opnd=1, part=lo, kind=sig, le=1, exact=1
  wnaf.n s_sig, stream=0, win=6
  wnaf.n k_sig, stream=1, win=4
  call ed_qtab
  call ed_ladder

  # [S]B - [k]A equals R when X = x_R Z and Y = y_R Z
  mmul.p u0, r14, ez
  mmul.p u1, r15, ez
  cmp.p ex, u0
  br !eq, ed_verify_invalid
  cmp.p ey, u1
  br !eq, ed_verify_invalid
  end

  # An R with y not below p fails once A has decoded
ed_verify_r_range:
  copy.p u0, a_raw
  call ed_decode
ed_verify_invalid:
  fail SIG_INVALID
ed_verify_off_curve:
  fail NOT_ON_CURVE
