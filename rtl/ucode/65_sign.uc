# Signing, key agreement and key generation

.entry SIGN, sign, full, forms=W
.entry ECDH, ecdh, full, forms=W
.entry KEYGEN, keygen, full, forms=W

.reg digest = r24
.reg e = r25
.reg r_sig = r26
.reg s_sig = r27
.reg k_nonce = r28
.reg d_key = r29
.reg r2n = r30

# ECDSA signature (r, s) of operand 0 with the key of the slot
sign:
  load.n digest, opnd=0, kind=digest
  digest.n e, digest
  kld.n d_key
  cmpm.n d_key
  br !lt, key_invalid
  br zero, key_invalid

  # Draw a nonce and run k G; a zero r or s comes back here
sign_nonce:
  rnd.n k_nonce
  blind.n k_nonce, stream=0, win=5
  call gmul_any
  call projective_x

  # Pick the reduction by p - n against n
  #
  # The compare and branch issue while the last product of projective_x is in
  # flight, so a curve with p <= 2n keeps its cycle count.
  cld.p t3, field=P_MINUS_N
  cld.p t5, field=N
  cmp.p t5, t3
  br lt, sign_reduce_bits

  # Reduce x mod n: x + p - n is below x exactly when x >= n
  madd.p t4, t2, t3
  cmp.p t4, t2
  sel.p r_sig, t4, t2, flag=lt
sign_reduced:
  cmp.n r_sig, r_sig
  br zero, sign_nonce

  # s = k^-1 (e + r d)
  cld.n r2n, field=R2_N
  mmul.n zbase, k_nonce, r2n
  call inv_n
  cld.n r2n, field=R2_N
  mmul.n t0, d_key, r2n
  mmul.n t0, r_sig, t0
  madd.n t0, e, t0
  mmul.n s_sig, t0, zinv
  cmp.n s_sig, s_sig
  br zero, sign_nonce
  store.n r_sig, elem=0
  store.n s_sig, elem=1
  end

# Shared x of d Q for the peer key in operand 0
ecdh:
  call peer_load
  br carry, ecdh_subgroup
ecdh_key:
  kld.n d_key
  cmpm.n d_key
  br !lt, key_invalid
  br zero, key_invalid
  blind.n d_key, stream=0, win=3
  call qtab_build_any
  call qmul_any
  cmp.p z1, z1
  br zero, ecdh_infinity
  call projective_x
  store.p t2, elem=0
  end
ecdh_infinity:
  fail INFINITY

  # Check n Q = O as (n - 1) Q + Q on the raw routines, keeping Q in r14 and r15
ecdh_subgroup:
  copy.p zinv, x2
  copy.p zbase, y2
  cld.n t4, field=N
  seti.n t5, value=1
  sub.n t4, t4, t5
  seti.n t5, value=0
  wnaf.n t5, stream=0, win=6
  wnaf.n t4, stream=1, win=4
  call qtab_raw
  call ladder_raw
  copy.p x2, zinv
  copy.p y2, zbase
  call madd_raw
  br inf, ecdh_key
  fail SUBGROUP

# New key d into the slot, and Q = d G as the result
keygen:
  rnd.n d_key
  kst.n d_key
  blind.n d_key, stream=0, win=5
  call gmul_any
  call projective_xy

  # Store Q only once the key slot is written
  sync
  store.p t2, elem=0
  store.p t3, elem=1
  end

key_invalid:
  fail KEY_INVALID

  # Reduce x mod n by Horner's rule over the bits of x when p > 2n
  #
  # Every bit takes the same micro-ops, and the bit enters by a select on the
  # digit index, so the count depends on bitlen(p) alone.
sign_reduce_bits:
  fixed.p t2, stream=0, win=1
  seti.n r_sig, value=0
  seti.n t6, value=0
  seti.n t7, value=1
sign_reduce_bit:
  nextd stream=0
  br dend, sign_reduced
  madd.n r_sig, r_sig, r_sig
  sel.n t4, t7, t6, idx0=1
  madd.n r_sig, r_sig, t4
  jmp sign_reduce_bit
