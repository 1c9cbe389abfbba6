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

# the loop counter and the temporaries of the loop body are not read after the loop
[match isk_seq_job]
gold-nomatch e
gate-nomatch e
gold-nomatch source_gap
gate-nomatch source_gap
gold-nomatch indexed_srca
gate-nomatch indexed_srca
gold-nomatch index_sel
gate-nomatch index_sel
gold-nomatch gap_*
gate-nomatch gap_*
