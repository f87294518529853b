[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . pkd_spad_fv.sv pkd_spad.v pkd_spad_load.v pkd_spad_run.v pkd_spad_arb.v pkd_spad_rd.v pkd_spad_src.v pkd_spad_stream.v pkd_spad_bank.v pkd_spad_chkimg.v pkd_spad_cap.v pkd_spad_cap_pack.v pkd_spad_cap_write.v pkd_spad_store.v pkd_ram_1p.v pkd_ram_1r1w.v pkd_reg_slice.v --top pkd_spad_fv
prep -top pkd_spad_fv

[files]
dv/formal/spad/pkd_spad_fv.sv
rtl/spad/pkd_spad.v
rtl/spad/pkd_spad_load.v
rtl/spad/pkd_spad_run.v
rtl/spad/pkd_spad_arb.v
rtl/spad/pkd_spad_rd.v
rtl/spad/pkd_spad_src.v
rtl/spad/pkd_spad_stream.v
rtl/spad/pkd_spad_bank.v
rtl/spad/pkd_spad_chkimg.v
rtl/spad/pkd_spad_cap.v
rtl/spad/pkd_spad_cap_pack.v
rtl/spad/pkd_spad_cap_write.v
rtl/spad/pkd_spad_store.v
rtl/common/pkd_ram_1p.v
rtl/common/pkd_ram_1r1w.v
rtl/common/pkd_reg_slice.v
rtl/include/pkd_defs.vh
rtl/include/pkd_job.vh
rtl/include/pkd_bank.vh
rtl/include/pkd_spad_regs.vh
rtl/include/pkd_seq_regs.vh
