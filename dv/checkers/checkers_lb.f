// Bound assertion checkers for the LB build
dv/checkers/ldm_aes_chk.sv
dv/checkers/ldm_axi_mst_chk.sv
dv/checkers/ldm_axil_slv_chk.sv
dv/checkers/ldm_axis_in_chk.sv
dv/checkers/ldm_axis_out_chk.sv
dv/checkers/ldm_cmd_chk.sv
dv/checkers/ldm_crc32_chk.sv
dv/checkers/ldm_dfb_chk.sv
dv/checkers/ldm_dfb_merge_chk.sv
dv/checkers/ldm_fifo_chk.sv
dv/checkers/ldm_dfb_lane_f32_chk.sv
dv/checkers/ldm_dnl_chk.sv
dv/checkers/ldm_fp32_add_chk.sv
dv/checkers/ldm_fp32_mul_chk.sv
dv/checkers/ldm_gacc_chk.sv
dv/checkers/ldm_gacc_lane_f32_chk.sv
dv/checkers/ldm_gacc_stream_chk.sv
dv/checkers/ldm_gather_chk.sv
dv/checkers/ldm_idx_chk.sv
dv/checkers/ldm_idx_dedup_chk.sv
dv/checkers/ldm_idx_fifo_chk.sv
dv/checkers/ldm_opt_chk.sv
dv/checkers/ldm_opt_entries_chk.sv
dv/checkers/ldm_opt_fetch_chk.sv
dv/checkers/ldm_opt_held_chk.sv
dv/checkers/ldm_opt_report_chk.sv
dv/checkers/ldm_opt_lane_bf16_chk.sv
dv/checkers/ldm_opt_param_f32_chk.sv
dv/checkers/ldm_opt_rsqrt_f32_chk.sv
dv/checkers/ldm_opt_sumsq_f32_chk.sv
dv/checkers/ldm_pkt_chk.sv
dv/checkers/ldm_pkt_quant_bf16_chk.sv
dv/checkers/ldm_pool_chk.sv
dv/checkers/ldm_pool_lane_bf16_chk.sv
dv/checkers/ldm_pool_vec_chk.sv
dv/checkers/ldm_pwr_chk.sv
dv/checkers/ldm_regs_chk.sv
dv/checkers/ldm_skid_buffer_chk.sv
dv/checkers/ldm_topk_chk.sv
dv/checkers/ldm_upq_chk.sv
dv/checkers/ldm_wr_chk.sv

// COVER POINTS OF THE TEST PLAN
dv/checkers/cover/ldm_axi_mst_cov.sv
dv/checkers/cover/ldm_axis_in_cov.sv
dv/checkers/cover/ldm_axis_out_cov.sv
dv/checkers/cover/ldm_bf16_round_cov.sv
dv/checkers/cover/ldm_cmd_cov.sv
dv/checkers/cover/ldm_core_cov.sv
dv/checkers/cover/ldm_fp32_add_cov.sv
dv/checkers/cover/ldm_fp32_mul_cov.sv
dv/checkers/cover/ldm_gather_cov.sv
dv/checkers/cover/ldm_idx_dedup_cov.sv
dv/checkers/cover/ldm_lb_top_cov.sv
dv/checkers/cover/ldm_opt_cov.sv
dv/checkers/cover/ldm_opt_param_f32_cov.sv
dv/checkers/cover/ldm_opt_rsqrt_f32_cov.sv
dv/checkers/cover/ldm_pkt_cov.sv
dv/checkers/cover/ldm_pkt_quant_bf16_cov.sv
dv/checkers/cover/ldm_pwr_cov.sv
dv/checkers/cover/ldm_reset_cov.sv
dv/checkers/cover/ldm_topk_cov.sv
dv/checkers/cover/ldm_upq_cov.sv
