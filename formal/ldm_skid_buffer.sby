[tasks]
beats

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -G WIDTH=8 --top ldm_skid_buffer ldm_skid_buffer.v ldm_skid_buffer_fv.sv
prep -top ldm_skid_buffer
flatten
setundef -undriven -anyseq
delete -port ldm_skid_buffer/o:*
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/lb/ldm_skid_buffer.v
ldm_skid_buffer_fv.sv
