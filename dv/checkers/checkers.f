// Bound assertion checkers for the LQ build
dv/checkers/ldm_ahb_mst_chk.sv
dv/checkers/ldm_apb_slv_chk.sv
dv/checkers/ldm_cmd_chk.sv
dv/checkers/ldm_dfb_chk.sv
dv/checkers/ldm_gacc_chk.sv
dv/checkers/ldm_formal_mirror_chk.sv
dv/checkers/ldm_gather_chk.sv
dv/checkers/ldm_idx_chk.sv
dv/checkers/ldm_idx_dedup_chk.sv
dv/checkers/ldm_idx_fifo_chk.sv
dv/checkers/ldm_opt_chk.sv
dv/checkers/ldm_opt_entries_chk.sv
dv/checkers/ldm_opt_fetch_chk.sv
dv/checkers/ldm_pkt_chk.sv
dv/checkers/ldm_pool_chk.sv
dv/checkers/ldm_pool_lane_chk.sv
dv/checkers/ldm_pwr_chk.sv
dv/checkers/ldm_qchannel_chk.sv
dv/checkers/ldm_regs_chk.sv
dv/checkers/ldm_topk_chk.sv
dv/checkers/ldm_upq_chk.sv
dv/checkers/ldm_wr_chk.sv
dv/checkers/ldm_wr_hazard_chk.sv
