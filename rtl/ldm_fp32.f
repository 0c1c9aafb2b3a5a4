// Binary32 and bfloat16 units shared by the LB datapaths
+incdir+rtl/include

rtl/core/ldm_mul16.v
rtl/core/ldm_fp32_add.v
rtl/core/ldm_fp32_mul.v
rtl/core/ldm_bf16_round.v

// LB optimizer arithmetic
rtl/core/ldm_opt_seed_table.v
rtl/core/ldm_opt_rsqrt.v
rtl/core/ldm_rb_table.v
rtl/core/ldm_opt_rsqrt_f32.v
rtl/core/ldm_opt_lane_bf16.v
rtl/core/ldm_opt_sumsq_f32.v
rtl/core/ldm_opt_param_f32.v
