# Ed25519 verification

.entry ED_VERIFY, ed_verify, forms=EDDSA

.reg s_sig = r0
.reg k_sig = r1
.reg digest_high = r2
.reg n_raw_ed = r3
.reg n_scaled = r4

# The loads name p, whose 32-byte elements give the lengths 32, 64 and 64
ed_verify:
  load.p r7, opnd=0, kind=raw, le=1, exact=1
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

  # Decode A, negate it and build its table
  copy.p u0, r7
  call ed_decode
  mneg.p ox, ox
  wnaf.n s_sig, stream=0, win=6
  wnaf.n k_sig, stream=1, win=4
  call ed_qtab
  call ed_ladder

  # Compare the encoding of [S]B - [k]A with R as integers
  call ed_encode
  load.p r7, opnd=1, part=hi, kind=raw, le=1, exact=1
  cmp.p u0, r7
  br !eq, ed_verify_invalid
  end

ed_verify_invalid:
  fail SIG_INVALID
