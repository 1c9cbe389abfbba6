# Register file reset loop with one extra iteration

[gold]
read_slang -I gold gold/isk_regs_coal.v gold/isk_regs_errlog.v gold/isk_regs.v --top isk_regs
prep -top isk_regs
memory_map

[gate]
read_slang -I gate gate/isk_regs_coal.v gate/isk_regs_errlog.v gate/isk_regs.v --top isk_regs
prep -top isk_regs
memory_map

[strategy sat]
use sat
depth 5
