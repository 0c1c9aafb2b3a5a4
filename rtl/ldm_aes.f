// AES-128 pipeline alone, for its own bench and synthesis
+incdir+rtl/include

rtl/core/ldm_aes.v
rtl/core/ldm_aes_key.v
rtl/core/ldm_aes_round.v
rtl/core/ldm_aes_sbox.v
