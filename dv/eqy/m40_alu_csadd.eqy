# Carry operand padded with ones above the width

# The segment registers differ above the width, so they are left unmatched.
[gold]
read_slang -I gold gold/isk_alu_csadd.v --top isk_alu_csadd
prep -top isk_alu_csadd

[gate]
read_slang -I gate gate/isk_alu_csadd.v --top isk_alu_csadd
prep -top isk_alu_csadd

[match isk_alu_csadd]
gold-nomatch g_seg\[9\].high_sum
gate-nomatch g_seg\[9\].high_sum
gold-nomatch low_reg
gate-nomatch low_reg
gold-nomatch high_reg
gate-nomatch high_reg
gold-nomatch save_carry
gate-nomatch save_carry
gold-nomatch sum_pad
gate-nomatch sum_pad

[strategy sat]
use sat
depth 5
