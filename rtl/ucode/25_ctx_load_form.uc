# Context load of the E and M forms

# CTX_LOAD branches by form after it has stored p, n and their constants and
# before it loads operand 1. At the branch the context holds P, N, ONE_P,
# ONE_N, R2_P and R2_N, FORMCHK has passed, and these registers are live.
#
#   r20  p, raw
#   r21  n, raw
#   r22  R mod p
#   r23  R mod n
#   r28  R^2 mod p
#   r29  R^2 mod n
#
# Form E continues at ctx_load_e and form M at ctx_load_m. A branch that has
# stored all its constants jumps to ctx_load_commit, which needs no register,
# and a failed check jumps to ctx_load_param, which ends the job with
# CTX_PARAM.
