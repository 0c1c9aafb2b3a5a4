[tasks]
ids: proof
hazard: proof haz
beats: proof
count: bounded
order: proof
slots: proof
words: bounded
reach: cover
lb_ids: proof
lb_hazard: proof haz
lb_beats: proof
lb_count: bounded
lb_order: proof
lb_slots: proof
lb_words: bounded
lb_reach: cover

[options]
proof: mode prove
proof: depth 3
bounded: mode bmc
count: depth 13
words: depth 15
lb_count: depth 13
lb_words: depth 15
cover: mode cover
cover: depth 20

[engines]
proof: smtbmc boolector
bounded: abc bmc3
cover: smtbmc yices

[script]
ids: read_slang -DFV_IDS -DFV_INV_IDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
hazard: read_slang -DFV_HAZARD -DFV_INV_REQ -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
beats: read_slang -DFV_BEATS -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
count: read_slang -DFV_BEATS -DFV_COUNT -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
order: read_slang -DFV_ORDER -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -DFV_INV_REQ -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
slots: read_slang -DFV_SLOTS -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
words: read_slang -DFV_WORDS -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
reach: read_slang -DFV_BEATS -DFV_WORDS -DFV_REACH -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_ids: read_slang -DFV_IDS -DFV_INV_IDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_hazard: read_slang -DFV_HAZARD -DFV_INV_REQ -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_beats: read_slang -DFV_BEATS -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_count: read_slang -DFV_BEATS -DFV_COUNT -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_order: read_slang -DFV_ORDER -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -DFV_INV_REQ -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_slots: read_slang -DFV_SLOTS -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_words: read_slang -DFV_WORDS -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_reach: read_slang -DFV_BEATS -DFV_WORDS -DFV_REACH -G NRC=2 -G NHAZ=2 -G NSLOT=3 -G BURST_BEATS=4 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
hierarchy -top ldm_gather
cutpoint ldm_gather/w:u_rob.rd_data
prep -top ldm_gather
flatten
setundef -undriven -anyseq
delete -port ldm_gather/o:*
~haz: cutpoint ldm_gather/w:haz_hit
memory_map -formal
opt -fast
bounded: techmap
bounded: opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
ldm_macro_2p_256x32.v
../rtl/wrap/ldm_ram_2p.v
../rtl/core/ldm_gather_req.v
../rtl/core/ldm_gather_align.v
../rtl/core/ldm_gather.v
ldm_gather_fv.sv
