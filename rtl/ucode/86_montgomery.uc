# Montgomery ladder and PMUL on M

# Double (x, z) in place and add it into (xs, zs), which differs from it by ladder_u
.macro mont_step_ops x, z, xs, zs
  madd.p t0, {x}, {z}
  msub.p t1, {x}, {z}
  madd.p t2, {xs}, {zs}
  msub.p t3, {xs}, {zs}
  mmul.p t4, t0, t0
  mmul.p t5, t1, t1
  mmul.p t3, t3, t0
  mmul.p t2, t2, t1
  msub.p t0, t4, t5
  mmul.p {x}, t4, t5
  mmul.p t1, t0, a24
  madd.p {xs}, t3, t2
  msub.p {zs}, t3, t2
  mmul.p {xs}, {xs}, {xs}
  mmul.p {zs}, {zs}, {zs}
  madd.p t1, t1, t4
  mmul.p {z}, t0, t1
  mmul.p {zs}, {zs}, ladder_u
.endm

# Ladder over the bits of stream 0 from (1 : 0) and (u : 1), leaving k (u : 1)
# in (ladder_x2 : ladder_z2)
mont_ladder:
  cld.p ladder_x2, field=ONE_P
  seti.p ladder_z2, value=0
  copy.p ladder_x3, ladder_u
  cld.p ladder_z3, field=ONE_P
mont_ladder_bit:
  nextd stream=0
  br dend, mont_ladder_done
  br !dzero, mont_ladder_one
  mont_step_ops ladder_x2, ladder_z2, ladder_x3, ladder_z3
  jmp mont_ladder_bit
mont_ladder_one:
  mont_step_ops ladder_x3, ladder_z3, ladder_x2, ladder_z2
  jmp mont_ladder_bit
mont_ladder_done:
  ret

.reg scalar = r22

  # Check u below p and k below 2^bitlen(p)
mont_pmul:
  load.p ladder_u, opnd=0
  load.p scalar, opnd=1
  cmpm.p ladder_u
  br !lt, point_range
  cmpm.p scalar
  br lt, mont_pmul_ladder
  copy.p t0, scalar
  ldcnt c0, bitlen.p
mont_pmul_shift:
  shr.p t0, t0
  loop c0, mont_pmul_shift
  cmp.p t0, t0
  br !zero, point_range

  # Run the ladder from Montgomery u
mont_pmul_ladder:
  fixed.p scalar, stream=0, win=1
  cld.p t0, field=R2_P
  cld.p a24, field=A24_M
  mmul.p ladder_u, ladder_u, t0
  call mont_ladder

  # Return u = X / Z, or zero for Z = 0
  cmp.p ladder_z2, ladder_z2
  br zero, mont_pmul_infinity
  copy.p ebase, ladder_z2
  call inv_p
  seti.p t1, value=1
  mmul.p t0, eacc, ladder_x2
  mmul.p t0, t0, t1
  store.p t0, elem=0
  end
mont_pmul_infinity:
  seti.p t0, value=0
  store.p t0, elem=0
  end
