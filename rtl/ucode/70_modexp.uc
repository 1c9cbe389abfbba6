# Modular exponentiation

.entry MODEXP, modexp

.reg modulus = r0
.reg result = r0
.reg base = r8
.reg exponent = r16
.reg info = r24
.reg m_value = v0
.reg accumulator = v1
.reg table = v3
.reg base_entry = v4

# b^e mod m into ceil(bitlen(m) / 8) bytes
modexp:
  load modulus, opnd=0, long=1
  load base, opnd=1, long=1
  load exponent, opnd=2, long=1, elen=1

  # Check m once every load has reported its range
  sync
  lchk info, modulus

  # Bind half or all of a store by N
  br carry, modexp_bind_three
  br zero, modexp_bind_whole
  lbind info
  jmp modexp_w4
modexp_bind_whole:
  lbind info, whole=1
  jmp modexp_w4
modexp_bind_three:
  lbind info, whole=1
  jmp modexp_w3

  # Stage m and b, and check b < m
modexp_setup:
  lmvi m_value, modulus
  lmvi base_entry, base, check=1
  br carry, modexp_range
  lcmp base_entry, m_value
  br !lt, modexp_range

  # Form R mod m, then R^2 mod m as 2^N R squared six times
  lrmod table
  ldbl accumulator, table
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator

  # Convert b
  lmul base_entry, base_entry, accumulator
  ret

.macro modexp_squares w
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator
  lmul accumulator, accumulator, accumulator
.if {w} > 3
  lmul accumulator, accumulator, accumulator
.endif
.endm

# Table and window loops for w-bit windows
.macro modexp_body w
modexp_w{w}:
  call modexp_setup

  # Build the entries b^2 R to b^(2^w - 1) R
  lmul v5, base_entry, base_entry
  lmul v6, v5, base_entry
  lmul v7, v6, base_entry
  lmul v8, v7, base_entry
  lmul v9, v8, base_entry
  lmul v10, v9, base_entry
.if {w} > 3
  lmul v11, v10, base_entry
  lmul v12, v11, base_entry
  lmul v13, v12, base_entry
  lmul v14, v13, base_entry
  lmul v15, v14, base_entry
  lmul v16, v15, base_entry
  lmul v17, v16, base_entry
  lmul v18, v17, base_entry
.endif

  # Start from one and recode the top piece
  lcopy accumulator, table
  lwin exponent, win={w}, first=1
  brx full_build, modexp_w{w}_full_piece

  # Skip the leading zero digits
  #
  # The accumulator is still one, so the first nonzero digit only multiplies.
modexp_w{w}_lead_piece:
  br zero, modexp_finish
modexp_w{w}_lead:
  nextd stream=0
  br dend, modexp_w{w}_lead_next
  br dzero, modexp_w{w}_lead
  jmp modexp_w{w}_product
modexp_w{w}_lead_next:
  lwin exponent, win={w}
  jmp modexp_w{w}_lead_piece

  # Square w times and multiply by the entry of a nonzero digit
modexp_w{w}_digit:
  nextd stream=0
  br dend, modexp_w{w}_next
  modexp_squares {w}
  br dzero, modexp_w{w}_digit
modexp_w{w}_product:
  lmul accumulator, table+idx0, accumulator
  jmp modexp_w{w}_digit
modexp_w{w}_next:
  lwin exponent, win={w}
  br !zero, modexp_w{w}_digit
  jmp modexp_finish

  # Square w times and multiply for every digit, entry 0 included
modexp_w{w}_full_piece:
  br zero, modexp_finish
modexp_w{w}_full_digit:
  nextd stream=0
  br dend, modexp_w{w}_full_next
  modexp_squares {w}
  lmul accumulator, table+idx0, accumulator
  jmp modexp_w{w}_full_digit
modexp_w{w}_full_next:
  lwin exponent, win={w}
  jmp modexp_w{w}_full_piece
.endm

modexp_body 4
modexp_body 3

  # Convert out of Montgomery form and store
modexp_finish:
  lmul accumulator, accumulator, one=1
  lmvo result, accumulator
  store result, info, long=1
  end

modexp_range:
  fail RANGE
