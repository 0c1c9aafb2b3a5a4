// LB build for synthesis, SG13G2 macros and clock gate cell
+incdir+rtl/include

// WRAPPERS
rtl/wrap/ldm_fifo.v
rtl/wrap/ldm_ram_1p.v
rtl/wrap/ldm_ram_2p.v
rtl/wrap/ldm_reset_sync.v
rtl/wrap/ldm_sync.v
rtl/wrap/sg13g2/ldm_clk_gate.v
rtl/wrap/sg13g2/ldm_macro_1p_1024x32.v
rtl/wrap/sg13g2/ldm_macro_1p_256x32.v
rtl/wrap/sg13g2/ldm_macro_1p_512x32.v
rtl/wrap/sg13g2/ldm_macro_2p_1024x32.v
rtl/wrap/sg13g2/ldm_macro_2p_256x32.v
rtl/wrap/sg13g2/ldm_macro_2p_512x32.v
rtl/wrap/sg13g2/ldm_macro_2p_64x32.v

// CORE
rtl/core/ldm_bf16_round.v
rtl/core/ldm_aes.v
rtl/core/ldm_aes_key.v
rtl/core/ldm_aes_round.v
rtl/core/ldm_aes_sbox.v
rtl/core/ldm_cmd.v
rtl/core/ldm_cmd_check.v
rtl/core/ldm_cmd_fence.v
rtl/core/ldm_cmd_fetch.v
rtl/core/ldm_cmd_report.v
rtl/core/ldm_core.v
rtl/core/ldm_crc32.v
rtl/core/ldm_dfb.v
rtl/core/ldm_dfb_lane_f32.v
rtl/core/ldm_dfb_merge.v
rtl/core/ldm_dfb_merge_lane_bf16.v
rtl/core/ldm_dfb_merge_walk.v
rtl/core/ldm_dfb_rows.v
rtl/core/ldm_dnl.v
rtl/core/ldm_dnl_decode.v
rtl/core/ldm_dnl_dequant.v
rtl/core/ldm_dnl_header.v
rtl/core/ldm_fp32_add.v
rtl/core/ldm_fp32_mul.v
rtl/core/ldm_gacc.v
rtl/core/ldm_gacc_lane_f32.v
rtl/core/ldm_gacc_stream.v
rtl/core/ldm_gather.v
rtl/core/ldm_gather_align.v
rtl/core/ldm_gather_req.v
rtl/core/ldm_idx.v
rtl/core/ldm_idx_dedup.v
rtl/core/ldm_idx_dedup_flush.v
rtl/core/ldm_idx_fetch.v
rtl/core/ldm_idx_fifo.v
rtl/core/ldm_idx_rows.v
rtl/core/ldm_mul16.v
rtl/core/ldm_opt.v
rtl/core/ldm_opt_entries.v
rtl/core/ldm_opt_fetch.v
rtl/core/ldm_opt_held.v
rtl/core/ldm_opt_lane_bf16.v
rtl/core/ldm_opt_lfsr.v
rtl/core/ldm_opt_param_f32.v
rtl/core/ldm_opt_rd_table.v
rtl/core/ldm_opt_report.v
rtl/core/ldm_opt_rsqrt.v
rtl/core/ldm_opt_rsqrt_f32.v
rtl/core/ldm_opt_seed_table.v
rtl/core/ldm_opt_sumsq_f32.v
rtl/core/ldm_opt_wb.v
rtl/core/ldm_pkt.v
rtl/core/ldm_pkt_frame.v
rtl/core/ldm_pkt_out.v
rtl/core/ldm_pkt_quant_bf16.v
rtl/core/ldm_pkt_ser.v
rtl/core/ldm_pool.v
rtl/core/ldm_pool_lane_bf16.v
rtl/core/ldm_pool_vec.v
rtl/core/ldm_pwr.v
rtl/core/ldm_rb_table.v
rtl/core/ldm_regs.v
rtl/core/ldm_topk.v
rtl/core/ldm_topk_bank.v
rtl/core/ldm_upq.v
rtl/core/ldm_wr.v

// LB TOP LEVEL
rtl/lb/ldm_axi_mst.v
rtl/lb/ldm_axil_slv.v
rtl/lb/ldm_axis_in.v
rtl/lb/ldm_axis_out.v
rtl/lb/ldm_lb_top.v
rtl/lb/ldm_skid_buffer.v
