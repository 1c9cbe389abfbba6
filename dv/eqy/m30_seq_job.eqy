# Sequencer job window loop with one extra iteration

[gold]
read_slang -I gold gold/isk_seq_job.v --top isk_seq_job
prep -top isk_seq_job
memory_map

[gate]
read_slang -I gate gate/isk_seq_job.v --top isk_seq_job
prep -top isk_seq_job
memory_map

[strategy sat]
use sat
depth 5

# the loop counter is not read after the loop
[match isk_seq_job]
gold-nomatch e
gate-nomatch e
