# Sequencer job against its RTL before the scoreboard split

[gold]
read_slang -I gold gold/isk_seq_decode.v gold/isk_seq_window.v gold/isk_seq_job.v --top isk_seq_job @PARAMS@
prep -top isk_seq_job
memory_map

[gate]
read_slang -I gate gate/isk_seq_decode.v gate/isk_seq_window.v gate/isk_seq_score.v gate/isk_seq_job.v --top isk_seq_job @PARAMS@
prep -top isk_seq_job
memory_map

# The scoreboard registers moved into u_score with their names. In build V the
# finish request equals quiet, and the two copies may keep either net as the
# driver of the other, so quiet is left to the output's partition.
[match isk_seq_job]
gate-match u_score.*_reg \1_reg
gold-nomatch quiet
gate-nomatch quiet

[strategy sat]
use sat
depth 5
