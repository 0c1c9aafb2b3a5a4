// Bound assertion checkers for the binary32 units and the bfloat16 pooling lane
dv/checkers/ldm_fp32_add_chk.sv
dv/checkers/ldm_fp32_mul_chk.sv
dv/checkers/ldm_bf16_round_chk.sv
dv/checkers/ldm_pool_lane_bf16_chk.sv
dv/checkers/ldm_opt_lane_bf16_chk.sv
dv/checkers/ldm_opt_param_f32_chk.sv
dv/checkers/ldm_opt_rsqrt_f32_chk.sv
dv/checkers/ldm_opt_sumsq_f32_chk.sv

// COVER POINTS OF THE TEST PLAN
dv/checkers/cover/ldm_fp32_add_cov.sv
dv/checkers/cover/ldm_fp32_mul_cov.sv
dv/checkers/cover/ldm_bf16_round_cov.sv
dv/checkers/cover/ldm_opt_param_f32_cov.sv
dv/checkers/cover/ldm_opt_rsqrt_f32_cov.sv
