[tasks]
writes
bursts

[options]
mode bmc
writes: depth 11
bursts: depth 10

[engines]
smtbmc boolector

[script]
~bursts: read_slang -DFV_COVER_WRITE -I . -G NWC=2 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_wr ldm_fifo.v ldm_wr.v ldm_wr_fv.sv
bursts: read_slang -DFV_COVER_BUS -I . -G NWC=2 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_wr ldm_fifo.v ldm_wr.v ldm_wr_fv.sv
prep -top ldm_wr
flatten
setundef -undriven -anyseq
delete -port ldm_wr/o:*
memory_map -formal
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/include/ldm_defs.vh
../rtl/wrap/ldm_fifo.v
../rtl/core/ldm_wr.v
ldm_wr_fv.sv
