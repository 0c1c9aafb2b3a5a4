[tasks]
packets
reach

[options]
packets: mode prove
packets: depth 4
reach: mode cover
reach: depth 16

[engines]
smtbmc yices

[script]
packets: read_slang --top ldm_axis_out ldm_axis_out.v ldm_axis_out_fv.sv
reach: read_slang -DFV_COVER --top ldm_axis_out ldm_axis_out.v ldm_axis_out_fv.sv
prep -top ldm_axis_out
flatten
setundef -undriven -anyseq
delete -port ldm_axis_out/o:*
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/lb/ldm_axis_out.v
ldm_axis_out_fv.sv
