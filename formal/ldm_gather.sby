[tasks]
ids
hazard
beats
order
slots
words

[options]
mode bmc
ids: depth 14
hazard: depth 4
beats: depth 10
order: depth 8
slots: depth 12
words: depth 14

[engines]
~hazard: abc bmc3
hazard: smtbmc yices

[script]
ids: read_slang -DFV_IDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
hazard: read_slang -DFV_HAZARD -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
beats: read_slang -DFV_BEATS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
order: read_slang -DFV_ORDER -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
slots: read_slang -DFV_SLOTS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
words: read_slang -DFV_WORDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
prep -top ldm_gather
flatten
memory_map -formal
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/wrap/ldm_ram_2p.v
../rtl/core/ldm_gather_req.v
../rtl/core/ldm_gather_align.v
../rtl/core/ldm_gather.v
ldm_gather_fv.sv
