[options]
mode prove
timeout 300
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . pkd_mxe_fv.sv pkd_mxe.v pkd_mxe_ctl.v pkd_mxe_pe.v --top pkd_mxe_fv
prep -top pkd_mxe_fv

[files]
dv/formal/mxe/pkd_mxe_fv.sv
rtl/mxe/pkd_mxe.v
rtl/mxe/pkd_mxe_ctl.v
rtl/mxe/pkd_mxe_pe.v
rtl/include/pkd_job.vh
