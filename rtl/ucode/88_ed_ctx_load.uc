# Context load of the Edwards form

.reg ed_p = r20
.reg ed_d = r24
.reg ed_d2 = r25
.reg ed_gx = r26
.reg ed_gy = r27
.reg ed_r2p = r28

# Entered from the CTX_LOAD dispatch with p in r20 and R^2 mod p in r28
ctx_load_e:
  load.p ed_d, opnd=1
  load.p ed_gx, opnd=2, part=hi
  load.p ed_gy, opnd=2, part=lo
  cmpm.p ed_d
  br !lt, ctx_load_param
  cmpm.p ed_gx
  br !lt, ctx_load_param
  cmpm.p ed_gy
  br !lt, ctx_load_param

  # Reject d = 0 and d = -1
  cmp.p ed_d, ed_d
  br zero, ctx_load_param
  seti.p u0, value=1
  sub.p u1, ed_p, u0
  cmp.p ed_d, u1
  br eq, ctx_load_param

  # Exponents (p - 1) / 2 and (p - 1) / 4, and whether p = 5 mod 8
  shr.p r1, u1
  shr.p r2, r1
  shr.p r3, r2
  add.p r3, r3, r3
  sub.p r3, r2, r3

  # Store d, 2d and G in Montgomery form
  mmul.p ed_d, ed_d, ed_r2p
  mmul.p ox, ed_gx, ed_r2p
  mmul.p oy, ed_gy, ed_r2p
  madd.p ed_d2, ed_d, ed_d
  cst ed_d, field=D_M
  cst ed_d2, field=D2_M
  cst ox, field=GX_M
  cst oy, field=GY_M

  # Make the constants visible to the CLDs of the routines
  sync

  # Check G against the curve
  ed_curve_ops
  cmp.p u1, u2
  br !eq, ctx_load_param

  # Reject a square d by its Legendre symbol d^((p - 1) / 2) = -1
  fixed.p r1, stream=0, win=4
  copy.p pbase, ed_d
  call ed_pow
  cld.p u0, field=ONE_P
  mneg.p u0, u0
  cmp.p pacc, u0
  br !eq, ctx_load_param

  # sqrt(-1) = 2^((p - 1) / 4) when p = 5 mod 8
  cmp.p r3, r3
  br zero, ctx_load_e_table
  fixed.p r2, stream=0, win=4
  cld.p u0, field=ONE_P
  madd.p pbase, u0, u0
  call ed_pow
  cst pacc, field=SQRTM1_M

  # 2G as the cached operand for the table
ctx_load_e_table:
  cld.p ox, field=GX_M
  cld.p oy, field=GY_M
  ed_from_affine
  call ed_dbl
  ed_cache_ops cm, cp, ct, cz

  # Build the table four points at a time
  cld.p ex, field=GX_M
  cld.p ey, field=GY_M
  cld.p ez, field=ONE_P
  copy.p ee, ex
  copy.p eh, ey
  call ctx_load_e_batch
  cst r16, field=TAB_X+0
  cst r20, field=TAB_Y+0
  cst r17, field=TAB_X+2
  cst r21, field=TAB_Y+2
  cst r18, field=TAB_X+4
  cst r22, field=TAB_Y+4
  cst r19, field=TAB_X+6
  cst r23, field=TAB_Y+6
  call ctx_load_e_next
  cst r16, field=TAB_X+8
  cst r20, field=TAB_Y+8
  cst r17, field=TAB_X+10
  cst r21, field=TAB_Y+10
  cst r18, field=TAB_X+12
  cst r22, field=TAB_Y+12
  cst r19, field=TAB_X+14
  cst r23, field=TAB_Y+14
  call ctx_load_e_next
  cst r16, field=TAB_X+16
  cst r20, field=TAB_Y+16
  cst r17, field=TAB_X+18
  cst r21, field=TAB_Y+18
  cst r18, field=TAB_X+20
  cst r22, field=TAB_Y+20
  cst r19, field=TAB_X+22
  cst r23, field=TAB_Y+22
  call ctx_load_e_next
  cst r16, field=TAB_X+24
  cst r20, field=TAB_Y+24
  cst r17, field=TAB_X+26
  cst r21, field=TAB_Y+26
  cst r18, field=TAB_X+28
  cst r22, field=TAB_Y+28
  cst r19, field=TAB_X+30
  cst r23, field=TAB_Y+30
  sync

  # Check n G = (0, 1) as (n - 1) G = -G over the new table
  cld.n u0, field=N
  seti.n u1, value=1
  sub.n u0, u0, u1
  seti.n u1, value=0
  wnaf.n u0, stream=0, win=6
  wnaf.n u1, stream=1, win=4
  call ed_ladder
  cld.p ox, field=GX_M
  cld.p oy, field=GY_M
  mmul.p u0, ox, ez
  mmul.p u1, oy, ez
  mneg.p u0, u0
  cmp.p ex, u0
  br !eq, ctx_load_param
  cmp.p ey, u1
  br !eq, ctx_load_param
  jmp ctx_load_commit

# Next batch starts at the last affine point plus 2G
ctx_load_e_next:
  copy.p ex, r19
  copy.p ey, r23
  cld.p ez, field=ONE_P
  copy.p ee, r19
  copy.p eh, r23
  call ed_add

# Four points from the accumulator in steps of 2G, affine in r16..r23
ctx_load_e_batch:
  copy.p r16, ex
  copy.p r20, ey
  copy.p r24, ez
  call ed_add
  copy.p r17, ex
  copy.p r21, ey
  copy.p r25, ez
  call ed_add
  copy.p r18, ex
  copy.p r22, ey
  copy.p r26, ez
  call ed_add
  copy.p r19, ex
  copy.p r23, ey
  copy.p r27, ez

  # Invert the four Z by one inversion of their product
  mmul.p r28, r24, r25
  mmul.p r29, r28, r26
  mmul.p ebase, r29, r27
  call inv_p
  mmul.p u0, eacc, r29
  mmul.p eacc, eacc, r27
  mmul.p r27, eacc, r28
  mmul.p eacc, eacc, r26
  mmul.p r26, eacc, r24
  mmul.p eacc, eacc, r25

  # Scale X and Y by 1 / Z
  mmul.p r16, r16, eacc
  mmul.p r17, r17, r26
  mmul.p r18, r18, r27
  mmul.p r19, r19, u0
  mmul.p r20, r20, eacc
  mmul.p r21, r21, r26
  mmul.p r22, r22, r27
  mmul.p r23, r23, u0
  ret
