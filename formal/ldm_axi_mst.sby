[tasks]
read proof
write proof
worder proof
reach

[options]
proof: mode prove
proof: depth 4
reach: mode cover
reach: depth 12

[engines]
proof: smtbmc yices
reach: smtbmc yices

[script]
read: read_slang -DFV_READ --top ldm_axi_mst ldm_skid_buffer.v ldm_axi_mst.v ldm_axi_mst_fv.sv
write: read_slang -DFV_WRITE --top ldm_axi_mst ldm_skid_buffer.v ldm_axi_mst.v ldm_axi_mst_fv.sv
reach: read_slang -DFV_READ -DFV_WRITE -DFV_WORDER -DFV_COVER --top ldm_axi_mst ldm_skid_buffer.v ldm_axi_mst.v ldm_axi_mst_fv.sv
worder: read_slang -DFV_WORDER --top ldm_axi_mst ldm_skid_buffer.v ldm_axi_mst.v ldm_axi_mst_fv.sv
prep -top ldm_axi_mst
flatten
setundef -undriven -anyseq
delete -port ldm_axi_mst/o:*
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/lb/ldm_skid_buffer.v
../rtl/lb/ldm_axi_mst.v
ldm_axi_mst_fv.sv
