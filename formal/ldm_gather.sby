[tasks]
ids proof
hazard proof haz
beats bounded
order bounded
slots bounded
words bounded
lb_ids: proof lb
lb_hazard: proof haz lb
lb_beats: bounded lb
lb_order: bounded lb
lb_slots: bounded lb
lb_words: bounded lb

[options]
proof: mode prove
proof: depth 3
bounded: mode bmc
beats: depth 10
order: depth 8
slots: depth 12
words: depth 14
lb_beats: depth 10
lb_order: depth 8
lb_slots: depth 12
lb_words: depth 14

[engines]
proof: smtbmc boolector
bounded: abc bmc3

[script]
ids: read_slang -DFV_IDS -DFV_INV_IDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
hazard: read_slang -DFV_HAZARD -DFV_INV_REQ -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
beats: read_slang -DFV_BEATS -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
order: read_slang -DFV_ORDER -DFV_INV_LIST -DFV_INV_REQ -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
slots: read_slang -DFV_SLOTS -DFV_INV_LIST -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
words: read_slang -DFV_WORDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=4 -G BURST_BOUND=1024 --top ldm_gather ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_ids: read_slang -DFV_IDS -DFV_INV_IDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_hazard: read_slang -DFV_HAZARD -DFV_INV_REQ -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_beats: read_slang -DFV_BEATS -DFV_INV_IDS -DFV_INV_LIST -DFV_INV_SHADOW -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_order: read_slang -DFV_ORDER -DFV_INV_LIST -DFV_INV_REQ -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_slots: read_slang -DFV_SLOTS -DFV_INV_LIST -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
lb_words: read_slang -DFV_WORDS -G NRC=3 -G NHAZ=2 -G BUS_BYTES=8 -G BURST_BOUND=4096 --top ldm_gather ldm_macro_2p_256x32.v ldm_ram_2p.v ldm_gather_req.v ldm_gather_align.v ldm_gather.v ldm_gather_fv.sv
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
