[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pkd_seq_bank_fv.sv pkd_seq_batq.v pkd_seq_issue.v --top pkd_seq_bank_fv
prep -top pkd_seq_bank_fv

[files]
dv/formal/seq_bank/pkd_seq_bank_fv.sv
rtl/seq/pkd_seq_batq.v
rtl/seq/pkd_seq_issue.v
rtl/include/pkd_job.vh
