[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I . pkd_seq_load_fv.sv pkd_seq_batq.v pkd_seq_issue.v --top pkd_seq_load_fv
prep -top pkd_seq_load_fv

[files]
dv/formal/seq_load/pkd_seq_load_fv.sv
rtl/seq/pkd_seq_batq.v
rtl/seq/pkd_seq_issue.v
rtl/include/pkd_job.vh
