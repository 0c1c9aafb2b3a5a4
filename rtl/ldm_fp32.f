// Binary32 and bfloat16 units shared by the LB datapaths
+incdir+rtl/include

rtl/core/ldm_mul16.v
rtl/core/ldm_fp32_add.v
rtl/core/ldm_fp32_mul.v
rtl/core/ldm_bf16_round.v
