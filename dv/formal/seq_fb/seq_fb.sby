[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I . pkd_seq_fb_fv.sv pkd_seq_fb.v pkd_seq_rlq.v pkd_ram_1r1w.v --top pkd_seq_fb_fv
prep -top pkd_seq_fb_fv

[files]
dv/formal/seq_fb/pkd_seq_fb_fv.sv
rtl/seq/pkd_seq_fb.v
rtl/seq/pkd_seq_rlq.v
rtl/common/pkd_ram_1r1w.v
