// Bound assertion checkers for the binary32 and bfloat16 units
dv/checkers/ldm_fp32_add_chk.sv
dv/checkers/ldm_fp32_mul_chk.sv
dv/checkers/ldm_bf16_round_chk.sv
