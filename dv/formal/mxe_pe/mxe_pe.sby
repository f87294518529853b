[options]
mode prove
timeout 300
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang pkd_mxe_pe_fv.sv pkd_mxe_pe.v --top pkd_mxe_pe_fv
prep -top pkd_mxe_pe_fv

[files]
dv/formal/mxe_pe/pkd_mxe_pe_fv.sv
rtl/mxe/pkd_mxe_pe.v
