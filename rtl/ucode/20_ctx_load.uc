# Context load

.entry CTX_LOAD, ctx_load

.reg p_raw = r20
.reg n_raw = r21
.reg one_p = r22
.reg one_n = r23
.reg a = r24
.reg b = r25
.reg gx = r26
.reg gy = r27
.reg r2p = r28
.reg r2n = r29
.reg diff = r30
.reg g2x = r30
.reg g2y = r31

ctx_load:
  load r20, opnd=0, kind=raw
  load r21, opnd=3, kind=raw
  modchk.p one_p, p_raw
  sync

  # Check n and store both moduli
  modchk.n one_n, n_raw
  cst p_raw, field=P
  cst one_p, field=ONE_P
  sync
  cst.n n_raw, field=N
  cst.n one_n, field=ONE_N

  # Double R mod m nw times, then square six times
  copy.p r2p, one_p
  ldcnt c0, nw.p
ctx_load_double_p:
  msml.p r2p, r2p, k=2
  loop c0, ctx_load_double_p
  copy.n r2n, one_n
  ldcnt c1, nw.n
ctx_load_double_n:
  msml.n r2n, r2n, k=2
  loop c1, ctx_load_double_n
  mmul.p r2p, r2p, r2p
  mmul.n r2n, r2n, r2n
  mmul.p r2p, r2p, r2p
  mmul.n r2n, r2n, r2n
  mmul.p r2p, r2p, r2p
  mmul.n r2n, r2n, r2n
  mmul.p r2p, r2p, r2p
  mmul.n r2n, r2n, r2n
  mmul.p r2p, r2p, r2p
  mmul.n r2n, r2n, r2n
  mmul.p r2p, r2p, r2p
  mmul.n r2n, r2n, r2n
  cst r2p, field=R2_P
  cst.n r2n, field=R2_N

  # Branch by form
  formchk
  brx form_e, ctx_load_e
  brx form_m, ctx_load_m

  # Load and check the curve
  load.p a, opnd=1, part=hi
  load.p b, opnd=1, part=lo
  load.p gx, opnd=2, part=hi
  load.p gy, opnd=2, part=lo
  cmpm.p a
  br !lt, ctx_load_param
  cmpm.p b
  br !lt, ctx_load_param
  cmpm.p gx
  br !lt, ctx_load_param
  cmpm.p gy
  br !lt, ctx_load_param
  aclass a
  cst a, field=A
  cst b, field=B

  # Convert the curve constants
  mmul.p a, a, r2p
  mmul.p b, b, r2p
  mmul.p gx, gx, r2p
  mmul.p gy, gy, r2p
  msml.p r31, b, k=3
  cst a, field=A_M
  cst b, field=B_M
  cst r31, field=B3_M
  cst gx, field=GX_M
  cst gy, field=GY_M

  # Reject 4a^3 + 27b^2 = 0
  mmul.p r0, a, a
  mmul.p r1, b, b
  mmul.p r0, r0, a
  msml.p r2, r1, k=3
  msml.p r0, r0, k=4
  msml.p r3, r2, k=8
  madd.p r3, r3, r2
  madd.p r0, r0, r3
  cmp.p r0, r0
  br zero, ctx_load_param

  # Check G against the curve
  mmul.p r0, gx, gx
  mmul.p r1, gy, gy
  mmul.p r2, a, gx
  mmul.p r0, r0, gx
  madd.p r2, r2, b
  madd.p r0, r0, r2
  cmp.p r0, r1
  br !eq, ctx_load_param

  # Store p - n when p > n, comparing word counts first
  ldcnt c0, nw.p
  ldcnt c1, nw.n
ctx_load_words:
  loop c0, ctx_load_words_p
  loop c1, ctx_load_p_small
  jmp ctx_load_difference
ctx_load_words_p:
  loop c1, ctx_load_words
ctx_load_difference:
  sub.p diff, p_raw, n_raw
  br !lt, ctx_load_difference_store
ctx_load_p_small:
  seti.p diff, value=0
ctx_load_difference_store:
  cst diff, field=P_MINUS_N

  # Record whether the group order is certainly n
  #
  # Field 14 is zero when 2n > p + 1 + 2^(c + 1), c = ceil(bitlen(p) / 2), and
  # all ones otherwise. The test is made as n > (p >> 1) + 1 + 2^c so that the
  # bound fits p's words, and an n above p, which may have a word more, passes
  # at once.
  seti.p r0, value=0
  cmp.p diff, diff
  br zero, ctx_load_order_store
  shr.p r1, p_raw
  seti.p r2, value=1
  add.p r1, r1, r2

  # Form 2^c, doubling on every second count
  ldcnt c0, bitlen.p
ctx_load_root:
  add.p r2, r2, r2
  loop c0, ctx_load_root_next
  jmp ctx_load_root_done
ctx_load_root_next:
  loop c0, ctx_load_root

  # Compare the bound with n, pick zero or all ones
ctx_load_root_done:
  add.p r1, r1, r2
  seti.p r3, value=1
  sub.p r3, r0, r3
  sub.p r1, r1, n_raw
  sel.p r0, r0, r3, flag=lt
ctx_load_order_store:
  cst r0, field=ORDER

  # Make CST data visible to the CLD reads below
  sync

  # Build affine 2G
  cld.p ax, field=GX_M
  cld.p ay, field=GY_M
  cld.p az, field=ONE_P
  call dbl_gen
  copy.p ebase, az
  call inv_p
  mmul.p t0, eacc, eacc
  mmul.p t1, t0, eacc
  mmul.p g2x, ax, t0
  mmul.p g2y, ay, t1

  # Build the table four points at a time
  cld.p ax, field=GX_M
  cld.p ay, field=GY_M
  cld.p az, field=ONE_P
  call ctx_load_batch
  cst r16, field=TAB_X+0
  cst r20, field=TAB_Y+0
  cst r17, field=TAB_X+2
  cst r21, field=TAB_Y+2
  cst r18, field=TAB_X+4
  cst r22, field=TAB_Y+4
  cst r19, field=TAB_X+6
  cst r23, field=TAB_Y+6
  call ctx_load_next
  cst r16, field=TAB_X+8
  cst r20, field=TAB_Y+8
  cst r17, field=TAB_X+10
  cst r21, field=TAB_Y+10
  cst r18, field=TAB_X+12
  cst r22, field=TAB_Y+12
  cst r19, field=TAB_X+14
  cst r23, field=TAB_Y+14
  call ctx_load_next
  cst r16, field=TAB_X+16
  cst r20, field=TAB_Y+16
  cst r17, field=TAB_X+18
  cst r21, field=TAB_Y+18
  cst r18, field=TAB_X+20
  cst r22, field=TAB_Y+20
  cst r19, field=TAB_X+22
  cst r23, field=TAB_Y+22
  call ctx_load_next
  cst r16, field=TAB_X+24
  cst r20, field=TAB_Y+24
  cst r17, field=TAB_X+26
  cst r21, field=TAB_Y+26
  cst r18, field=TAB_X+28
  cst r22, field=TAB_Y+28
  cst r19, field=TAB_X+30
  cst r23, field=TAB_Y+30
ctx_load_commit:
  end

ctx_load_param:
  fail CTX_PARAM

# Next batch starts at the last affine point plus 2G
ctx_load_next:
  copy.p ax, r19
  copy.p ay, r23
  cld.p az, field=ONE_P
  copy.p bx, g2x
  copy.p by, g2y
  call madd_gen

# Four points from (ax, ay, az) in steps of 2G, affine in r16..r23
ctx_load_batch:
  copy.p r16, ax
  copy.p r20, ay
  copy.p r24, az
  copy.p bx, g2x
  copy.p by, g2y
  call madd_gen
  copy.p r17, ax
  copy.p r21, ay
  copy.p r25, az
  call madd_gen
  copy.p r18, ax
  copy.p r22, ay
  copy.p r26, az
  call madd_gen
  copy.p r19, ax
  copy.p r23, ay
  copy.p r27, az

  # Invert the four Z by one inversion of their product
  mmul.p r28, r24, r25
  mmul.p r29, r28, r26
  mmul.p ebase, r29, r27
  call inv_p
  mmul.p bz, eacc, r29
  mmul.p eacc, eacc, r27
  mmul.p r27, eacc, r28
  mmul.p eacc, eacc, r26
  mmul.p r26, eacc, r24
  mmul.p eacc, eacc, r25

  # Scale by Z^-2 and Z^-3
  mmul.p t0, eacc, eacc
  mmul.p t1, r26, r26
  mmul.p t2, r27, r27
  mmul.p t3, bz, bz
  mmul.p r16, r16, t0
  mmul.p r17, r17, t1
  mmul.p r18, r18, t2
  mmul.p r19, r19, t3
  mmul.p t0, t0, eacc
  mmul.p t1, t1, r26
  mmul.p t2, t2, r27
  mmul.p t3, t3, bz
  mmul.p r20, r20, t0
  mmul.p r21, r21, t1
  mmul.p r22, r22, t2
  mmul.p r23, r23, t3
  ret
