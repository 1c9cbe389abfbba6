# Key message buffer loop with one extra iteration

[gold]
read_slang -I gold gold/isk_key_rx.v --top isk_key_rx
prep -top isk_key_rx
memory_map

[gate]
read_slang -I gate gate/isk_key_rx.v --top isk_key_rx
prep -top isk_key_rx
memory_map

[strategy sat]
use sat
depth 5
