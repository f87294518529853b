[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pkd_seq_in_fv.sv pkd_seq_in.v pkd_seq_pair.v --top pkd_seq_in_fv
prep -top pkd_seq_in_fv

[files]
dv/formal/seq_in/pkd_seq_in_fv.sv
rtl/seq/pkd_seq_in.v
rtl/seq/pkd_seq_pair.v
rtl/include/pkd_defs.vh
