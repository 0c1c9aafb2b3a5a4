[tasks]
interlock lq proof
order lq bounded
interlock_lb lb proof
order_lb lb bounded
reach lq cover
reach_lb lb cover

[options]
bounded: mode bmc
proof: mode prove
cover: mode cover
order: depth 24
order_lb: depth 22
interlock: depth 12
interlock_lb: depth 14
reach: depth 26
reach_lb: depth 30

[engines]
bounded: abc bmc3
proof: smtbmc yices
cover: smtbmc yices

[script]
interlock: read_slang -DFV_INTERLOCK -I . -G ELEM_FMT=0 -G LANES=2 -G BUS_W=32 --top ldm_gacc ldm_fifo.v ldm_ram_2p.v ldm_macro_2p_1024x32.v ldm_macro_2p_512x32.v ldm_macro_2p_256x32.v ldm_mul16.v ldm_idx_fifo.v ldm_fp32_add.v ldm_fp32_mul.v ldm_rb_table.v ldm_gacc_fetch.v ldm_gacc_stream.v ldm_gacc_lane_i16.v ldm_gacc_lane_f32.v ldm_gacc.v ldm_gacc_fv.sv
reach: read_slang -DFV_REACH -I . -G ELEM_FMT=0 -G LANES=2 -G BUS_W=32 --top ldm_gacc ldm_fifo.v ldm_ram_2p.v ldm_macro_2p_1024x32.v ldm_macro_2p_512x32.v ldm_macro_2p_256x32.v ldm_mul16.v ldm_idx_fifo.v ldm_fp32_add.v ldm_fp32_mul.v ldm_rb_table.v ldm_gacc_fetch.v ldm_gacc_stream.v ldm_gacc_lane_i16.v ldm_gacc_lane_f32.v ldm_gacc.v ldm_gacc_fv.sv
order: read_slang -DFV_ORDER -I . -G ELEM_FMT=0 -G LANES=2 -G BUS_W=32 --top ldm_gacc ldm_fifo.v ldm_ram_2p.v ldm_macro_2p_1024x32.v ldm_macro_2p_512x32.v ldm_macro_2p_256x32.v ldm_mul16.v ldm_idx_fifo.v ldm_fp32_add.v ldm_fp32_mul.v ldm_rb_table.v ldm_gacc_fetch.v ldm_gacc_stream.v ldm_gacc_lane_i16.v ldm_gacc_lane_f32.v ldm_gacc.v ldm_gacc_fv.sv
interlock_lb: read_slang -DFV_INTERLOCK -I . -G ELEM_FMT=1 -G LANES=4 -G BUS_W=64 --top ldm_gacc ldm_fifo.v ldm_ram_2p.v ldm_macro_2p_1024x32.v ldm_macro_2p_512x32.v ldm_macro_2p_256x32.v ldm_macro_2p_64x32.v ldm_mul16.v ldm_idx_fifo.v ldm_fp32_add.v ldm_fp32_mul.v ldm_rb_table.v ldm_gacc_fetch.v ldm_gacc_stream.v ldm_gacc_lane_i16.v ldm_gacc_lane_f32.v ldm_gacc.v ldm_gacc_fv.sv
reach_lb: read_slang -DFV_REACH -I . -G ELEM_FMT=1 -G LANES=4 -G BUS_W=64 --top ldm_gacc ldm_fifo.v ldm_ram_2p.v ldm_macro_2p_1024x32.v ldm_macro_2p_512x32.v ldm_macro_2p_256x32.v ldm_macro_2p_64x32.v ldm_mul16.v ldm_idx_fifo.v ldm_fp32_add.v ldm_fp32_mul.v ldm_rb_table.v ldm_gacc_fetch.v ldm_gacc_stream.v ldm_gacc_lane_i16.v ldm_gacc_lane_f32.v ldm_gacc.v ldm_gacc_fv.sv
order_lb: read_slang -DFV_ORDER -I . -G ELEM_FMT=1 -G LANES=4 -G BUS_W=64 --top ldm_gacc ldm_fifo.v ldm_ram_2p.v ldm_macro_2p_1024x32.v ldm_macro_2p_512x32.v ldm_macro_2p_256x32.v ldm_macro_2p_64x32.v ldm_mul16.v ldm_idx_fifo.v ldm_fp32_add.v ldm_fp32_mul.v ldm_rb_table.v ldm_gacc_fetch.v ldm_gacc_stream.v ldm_gacc_lane_i16.v ldm_gacc_lane_f32.v ldm_gacc.v ldm_gacc_fv.sv
hierarchy -top ldm_gacc
proc
opt_clean
memory_map -formal
lq: cutpoint ldm_gacc/w:buf_filled ldm_gacc/w:grad_data ldm_gacc/w:fetch_fail ldm_gacc/w:fetch_idle ldm_gacc/w:fetch_item ldm_gacc/w:fetch_addr ldm_gacc/w:fetch_sel ldm_gacc/w:gq_ready ldm_gacc/w:gr_valid ldm_gacc/w:gr_err ldm_gacc/w:grad_req_valid ldm_gacc/w:grad_req_addr ldm_gacc/w:grad_req_bytes ldm_gacc/w:grad_rsp_ready
lb: cutpoint ldm_gacc/w:buf_filled ldm_gacc/w:grad_data ldm_gacc/w:fetch_fail ldm_gacc/w:fetch_idle ldm_gacc/w:fetch_item ldm_gacc/w:fetch_sel ldm_gacc/w:gq_ready ldm_gacc/w:gr_valid ldm_gacc/w:gs_ready
lb: cutpoint ldm_fp32_mul ldm_fp32_add
prep -top ldm_gacc
flatten
memory_map -formal
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
../rtl/include/ldm_defs.vh
../rtl/include/ldm_desc.vh
../rtl/include/ldm_fp32.vh
../rtl/wrap/ldm_fifo.v
../rtl/wrap/ldm_ram_2p.v
ldm_macro_2p_1024x32.v
../rtl/wrap/sim/ldm_macro_2p_512x32.v
../rtl/wrap/sim/ldm_macro_2p_256x32.v
../rtl/wrap/sim/ldm_macro_2p_64x32.v
../rtl/core/ldm_mul16.v
../rtl/core/ldm_idx_fifo.v
../rtl/core/ldm_fp32_add.v
../rtl/core/ldm_fp32_mul.v
../rtl/core/ldm_rb_table.v
../rtl/core/ldm_gacc_fetch.v
../rtl/core/ldm_gacc_stream.v
../rtl/core/ldm_gacc_lane_i16.v
../rtl/core/ldm_gacc_lane_f32.v
../rtl/core/ldm_gacc.v
ldm_gacc_fv.sv
