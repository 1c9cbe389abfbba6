# Sequencer job window loop with one extra iteration

[gold]
read_slang -I gold gold/isk_seq_decode.v gold/isk_seq_window.v gold/isk_seq_score.v gold/isk_seq_job.v --top isk_seq_job
prep -top isk_seq_job
memory_map

[gate]
read_slang -I gate gate/isk_seq_decode.v gate/isk_seq_window.v gate/isk_seq_score.v gate/isk_seq_job.v --top isk_seq_job
prep -top isk_seq_job
memory_map

[strategy sat]
use sat
depth 5

# the loop counter and the temporaries of the loop body are not read after the loop
[match isk_seq_job]
gold-nomatch u_window.e
gate-nomatch u_window.e
gold-nomatch u_window.source_gap
gate-nomatch u_window.source_gap
gold-nomatch u_window.indexed_srca
gate-nomatch u_window.indexed_srca
gold-nomatch u_window.index_sel
gate-nomatch u_window.index_sel
gold-nomatch u_window.gap_*
gate-nomatch u_window.gap_*
