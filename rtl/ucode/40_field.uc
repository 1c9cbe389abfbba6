# Raw field commands

.entry FADD, fadd
.entry FSUB, fsub
.entry FMUL, fmul
.entry FSQR, fsqr
.entry FINV, finv
.entry FEXP, fexp

fadd:
  brx mod_n, fadd_n
  jmp fadd_p
fsub:
  brx mod_n, fsub_n
  jmp fsub_p
fmul:
  brx mod_n, fmul_n
  jmp fmul_p
fsqr:
  brx mod_n, fsqr_n
  jmp fsqr_p
finv:
  brx mod_n, finv_n
  jmp finv_p
fexp:
  brx mod_n, fexp_n
  jmp fexp_p

.macro field_body m, R2, ONE
fadd_{m}:
  call field_two_{m}
  madd.{m} r2, r0, r1
  store.{m} r2
  end

fsub_{m}:
  call field_two_{m}
  msub.{m} r2, r0, r1
  store.{m} r2
  end

fmul_{m}:
  call field_two_{m}
  cld.{m} r3, field={R2}
  mmul.{m} r2, r0, r3
  mmul.{m} r2, r2, r1
  store.{m} r2
  end

fsqr_{m}:
  call field_one_{m}
  cld.{m} r3, field={R2}
  mmul.{m} r2, r0, r3
  mmul.{m} r2, r2, r0
  store.{m} r2
  end

finv_{m}:
  call field_one_{m}
  cmp.{m} r0, r0
  br zero, field_range
  cld.{m} r3, field={R2}
  mmul.{m} ebase, r0, r3
  call inv_{m}
  seti.{m} r2, value=1
  mmul.{m} r2, eacc, r2
  store.{m} r2
  end

  # Raise to e >> bitlen(m) first, then go on with the low bits of e
fexp_{m}:
  load.{m} r0, opnd=0
  load.{m} r1, opnd=1
  cmpm.{m} r0
  br !lt, field_range
  cld.{m} r3, field={R2}
  mmul.{m} ebase, r0, r3
  copy.{m} r2, r1
  ldcnt c0, bitlen.{m}
fexp_{m}_shift:
  shr.{m} r2, r2
  loop c0, fexp_{m}_shift
  fixed.{m} r2, stream=0, win=1
  cld.{m} eacc, field={ONE}
  call exp_{m}
  fixed.{m} r1, stream=0, win=1
  call exp_{m}
  seti.{m} r2, value=1
  mmul.{m} r2, eacc, r2
  store.{m} r2
  end

field_two_{m}:
  load.{m} r1, opnd=1
  cmpm.{m} r1
  br !lt, field_range
field_one_{m}:
  load.{m} r0, opnd=0
  cmpm.{m} r0
  br !lt, field_range
  ret
.endm

field_body p, R2_P, ONE_P
field_body n, R2_N, ONE_N

field_range:
  fail RANGE
