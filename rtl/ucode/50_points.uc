# Point commands

.entry KEY_CHECK, point_check, forms=W
.entry PCHECK, point_check, forms=W|E
.entry DECOMPRESS, decompress, forms=W
.entry PADD, point_add, forms=W|E
.entry PDBL, point_double, forms=W|E
.entry PMUL, point_multiply, forms=W|E|M
.entry PMUL2, point_multiply2, forms=W|E

# Load operand k as an affine point into Montgomery (bx, by)
.macro point_load k
  load.p r16, opnd={k}, part=hi
  load.p r17, opnd={k}, part=lo
  cmpm.p r16
  br !lt, point_range
  cmpm.p r17
  br !lt, point_range
  cld.p r18, field=R2_P
  mmul.p bx, r16, r18
  mmul.p by, r17, r18
.endm

point_check:
  brx form_e, ed_point_check
  point_load 0
  call on_curve
  end

point_double:
  brx form_e, ed_point_double
  point_load 0
  call on_curve
  copy.p ax, bx
  copy.p ay, by
  cld.p az, field=ONE_P
  setf inf=0
  call dbl_raw
  jmp point_store

point_add:
  brx form_e, ed_point_add
  point_load 1
  call on_curve
  copy.p r28, bx
  copy.p r29, by
  point_load 0
  call on_curve
  copy.p ax, bx
  copy.p ay, by
  cld.p az, field=ONE_P
  copy.p bx, r28
  copy.p by, r29
  setf inf=0
  call madd_raw
  jmp point_store

  # Run s P as 0 G + s P, so the stream-0 digits are all zero
point_multiply:
  brx form_e, ed_point_multiply
  brx form_m, mont_pmul
  load.n r10, opnd=1
  cmpm.n r10
  br !lt, point_range
  point_load 0
  call on_curve
  seti.n r11, value=0
  wnaf.n r11, stream=0, win=6
  wnaf.n r10, stream=1, win=4
  call qtab_raw
  call ladder_raw
  jmp point_store

  # Keep s P as affine Montgomery (eacc, ebase) and its infinity in r31 while t Q runs
point_multiply2:
  brx form_e, ed_point_multiply2
  load.n r10, opnd=1
  load.n r9, opnd=3
  cmpm.n r10
  br !lt, point_range
  cmpm.n r9
  br !lt, point_range
  point_load 2
  call on_curve
  point_load 0
  call on_curve
  seti.n r11, value=0
  wnaf.n r11, stream=0, win=6
  wnaf.n r10, stream=1, win=4
  call qtab_raw
  call ladder_raw
  seti.p r31, value=1
  br inf, point_multiply2_second
  seti.p r31, value=0
  copy.p ebase, az
  call inv_p
  mmul.p t0, eacc, eacc
  mmul.p t1, t0, eacc
  mmul.p ebase, ay, t1
  mmul.p eacc, ax, t0
point_multiply2_second:
  point_load 2
  load.n r9, opnd=3
  seti.n r11, value=0
  wnaf.n r11, stream=0, win=6
  wnaf.n r9, stream=1, win=4
  call qtab_raw
  call ladder_raw
  cmp.p r31, r31
  br !zero, point_store
  copy.p bx, eacc
  copy.p by, ebase
  call madd_raw

point_store:
  call to_affine
  store.p ax, elem=0
  store.p ay, elem=1
  end

point_range:
  fail RANGE

  # Square root by (p + 1) / 4, so p = 3 mod 4 is required
decompress:
  cld.p r20, field=P
  seti.p r21, value=1
  add.p r22, r20, r21
  shr.p r23, r22
  shr.p r23, r23
  add.p r24, r23, r23
  add.p r24, r24, r24
  sub.p r24, r24, r22
  br !zero, decompress_param
  load.p r16, opnd=0
  cmpm.p r16
  br !lt, point_range
  cld.p r18, field=R2_P
  mmul.p bx, r16, r18
  mmul.p t0, bx, bx
  cld.p t2, field=B_M
  mmul.p t0, t0, bx
  cld.p t3, field=A_M
  mmul.p t3, t3, bx
  madd.p t0, t0, t2
  madd.p ebase, t0, t3
  fixed.p r23, stream=0, win=1
  cld.p eacc, field=ONE_P
  call exp_p
  mmul.p t1, eacc, eacc
  cmp.p t1, ebase
  br !eq, decompress_not_square
  mmul.p ay, eacc, r21
  shr.p t4, ay
  add.p t4, t4, t4
  sub.p t4, ay, t4
  br zero, decompress_even
  brx y_odd, decompress_store
  mneg.p ay, ay
  jmp decompress_store
decompress_even:
  brx !y_odd, decompress_store
  mneg.p ay, ay
decompress_store:
  store.p r16, elem=0
  store.p ay, elem=1
  end
decompress_param:
  fail CTX_PARAM
decompress_not_square:
  fail NOT_SQUARE
