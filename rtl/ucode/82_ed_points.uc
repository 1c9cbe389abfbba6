# Point commands on the Edwards form

# Load operand k as an affine point into Montgomery (ox, oy) and check it
.macro ed_point_load k
  load.p u0, opnd={k}, part=hi
  load.p u1, opnd={k}, part=lo
  cmpm.p u0
  br !lt, ed_point_range
  cmpm.p u1
  br !lt, ed_point_range
  cld.p u2, field=R2_P
  mmul.p ox, u0, u2
  mmul.p oy, u1, u2
  call ed_on_curve
.endm

ed_point_check:
  ed_point_load 0
  end

ed_point_double:
  ed_point_load 0
  ed_from_affine
  call ed_dbl
  jmp ed_point_store

  # Keep P in r14 and r15 while Q is loaded
ed_point_add:
  ed_point_load 0
  copy.p pacc, ox
  copy.p pbase, oy
  ed_point_load 1
  ed_from_affine
  copy.p ox, pacc
  copy.p oy, pbase
  call ed_madd
  jmp ed_point_store

  # Run k P as 0 G + k P, so the stream-0 digits are all zero
ed_point_multiply:
  load.n r16, opnd=1
  cmpm.n r16
  br !lt, ed_point_range
  ed_point_load 0
  load.n r16, opnd=1
  seti.n r17, value=0
  wnaf.n r17, stream=0, win=6
  wnaf.n r16, stream=1, win=4
  call ed_qtab
  call ed_ladder
  jmp ed_point_store

  # Keep s P as affine Montgomery in r14 and r15 while t Q runs
ed_point_multiply2:
  load.n r16, opnd=1
  load.n r17, opnd=3
  cmpm.n r16
  br !lt, ed_point_range
  cmpm.n r17
  br !lt, ed_point_range
  ed_point_load 2
  ed_point_load 0
  load.n r16, opnd=1
  seti.n r17, value=0
  wnaf.n r17, stream=0, win=6
  wnaf.n r16, stream=1, win=4
  call ed_qtab
  call ed_ladder
  call ed_to_affine
  cld.p u0, field=R2_P
  mmul.p pacc, ox, u0
  mmul.p pbase, oy, u0
  ed_point_load 2
  load.n r16, opnd=3
  seti.n r17, value=0
  wnaf.n r17, stream=0, win=6
  wnaf.n r16, stream=1, win=4
  call ed_qtab
  call ed_ladder
  copy.p ox, pacc
  copy.p oy, pbase
  call ed_madd

ed_point_store:
  call ed_to_affine
  store.p ox, elem=0
  store.p oy, elem=1
  end

ed_point_range:
  fail RANGE
