[tasks]
prove_mul prove port_mul
prove_alu prove port_alu
prove_aux prove port_aux
cover_mul cover port_mul
cover_aux cover port_aux

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
timeout 900

[engines]
# Bitwuzla decides the MUL port's induction step in about a minute, where Yices and Boolector ran
# past 1,800 s
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
port_mul: read_slang -I . isk_rr_arb.v isk_ucode_cut.sv isk_seq_decode.v isk_seq_window.v isk_seq_score.v isk_seq_job.v isk_seq_popcount.v isk_seq_events.v isk_seq_bind.v isk_seq_start.v isk_seq_arb.v isk_seq_port.v isk_seq_issue.v isk_seq.v isk_seq_formal.sv --unroll-limit=20000 --top isk_seq_formal -G PORT=0
port_alu: read_slang -I . isk_rr_arb.v isk_ucode_cut.sv isk_seq_decode.v isk_seq_window.v isk_seq_score.v isk_seq_job.v isk_seq_popcount.v isk_seq_events.v isk_seq_bind.v isk_seq_start.v isk_seq_arb.v isk_seq_port.v isk_seq_issue.v isk_seq.v isk_seq_formal.sv --unroll-limit=20000 --top isk_seq_formal -G PORT=1
port_aux: read_slang -I . isk_rr_arb.v isk_ucode_cut.sv isk_seq_decode.v isk_seq_window.v isk_seq_score.v isk_seq_job.v isk_seq_popcount.v isk_seq_events.v isk_seq_bind.v isk_seq_start.v isk_seq_arb.v isk_seq_port.v isk_seq_issue.v isk_seq.v isk_seq_formal.sv --unroll-limit=20000 --top isk_seq_formal -G PORT=2
# Cut every output of the job contexts, so that each becomes a free input
cutpoint w:dut.mul_offer w:dut.alu_offer w:dut.aux_offer w:dut.job_unit w:dut.job_op
cutpoint w:dut.job_dst w:dut.job_srca w:dut.job_srcb w:dut.job_msel w:dut.job_imm w:dut.job_nw
cutpoint w:dut.job_ctx w:dut.job_writes w:dut.fetch_request w:dut.fetch_addr w:dut.finish_request
cutpoint w:dut.job_status w:dut.job_took_ref w:dut.job_is_load
cutpoint w:dut.job_mul_unit w:dut.job_long w:dut.job_lane w:dut.job_lctx w:dut.job_bound w:dut.job_whole
cutpoint w:dut.bind_request w:dut.bind_whole
prep -top isk_seq_formal
# Drop the keep of the issue ports' per-job registers, which only the cut job contexts read
setattr -unset keep c:*
opt_clean
memory_map
# Give the undefined bits of out-of-range part selects a free value, which abc
# cannot take as constants
techmap
opt -fast
setundef -anyseq

[files]
rtl/isk_defs.vh
rtl/isk_rr_arb.v
dv/formal/seq/isk_ucode_cut.sv
rtl/isk_seq_class.vh
rtl/isk_seq_decode.v
rtl/isk_seq_window.v
rtl/isk_seq_score.v
rtl/isk_seq_job.v
rtl/isk_seq_popcount.v
rtl/isk_seq_events.v
rtl/isk_seq_bind.v
rtl/isk_seq_start.v
rtl/isk_seq_arb.v
rtl/isk_seq_port.v
rtl/isk_seq_issue.v
rtl/isk_seq.v
dv/formal/seq/isk_seq_formal.sv
