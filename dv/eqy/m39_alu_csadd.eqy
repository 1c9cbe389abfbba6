# Carry-resolve loop with one extra iteration

[gold]
read_slang -I gold gold/isk_alu_csadd.v --top isk_alu_csadd
prep -top isk_alu_csadd

[gate]
read_slang -I gate gate/isk_alu_csadd.v --top isk_alu_csadd
prep -top isk_alu_csadd

# the loop temporaries are not read after the loop
[match isk_alu_csadd]
gold-nomatch carry
gate-nomatch carry
gold-nomatch i
gate-nomatch i

[strategy sat]
use sat
depth 5
