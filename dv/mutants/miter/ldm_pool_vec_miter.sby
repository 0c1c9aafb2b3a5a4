[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . ldm_mul16.v ldm_fp32_mul.v ldm_idx_fifo.v ldm_pool_vec.v ldm_pool_vec_mutant.v ldm_pool_vec_miter.sv --top ldm_pool_vec_miter
hierarchy -top ldm_pool_vec_miter
cutpoint w:u_*.g_elem*.u_mean.out_result
cutpoint w:u_*.u_data.head w:u_*.u_data.count w:u_*.u_data.empty w:u_*.u_data.full
prep -top ldm_pool_vec_miter
memory_map -formal
opt -fast
setundef -undriven -anyseq
opt_clean

[files]
ldm_fp32.vh
ldm_mul16.v
ldm_fp32_mul.v
ldm_idx_fifo.v
ldm_pool_vec.v
ldm_pool_vec_mutant.v
ldm_pool_vec_miter.sv
