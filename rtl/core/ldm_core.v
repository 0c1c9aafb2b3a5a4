// Build-independent engine core: every unit between the register port and the memory port.
module ldm_core #(
    parameter integer ELEM_FMT    = 0,             // 0 int16 (LQ), 1 bfloat16 (LB)
    parameter integer LANES       = 2,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer WR_BURST    = 16,            // longest write burst in beats
    parameter integer BUS_W       = BUS_BYTES * 8
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire        rg_sel,
    input  wire        rg_valid,
    input  wire        rg_write,
    input  wire [11:0] rg_addr,
    input  wire [31:0] rg_wdata,
    input  wire [ 3:0] rg_wstrb,
    output wire        rg_done,
    output wire [31:0] rg_rdata,
    output wire        rg_err,

    // MEMORY PORT, READ
    output wire             mem_ar_valid,
    input  wire             mem_ar_ready,
    output wire [      2:0] mem_ar_id,
    output wire [     31:0] mem_ar_addr,
    output wire [      3:0] mem_ar_len,
    input  wire             mem_r_valid,
    output wire             mem_r_ready,
    input  wire [      2:0] mem_r_id,
    input  wire [BUS_W-1:0] mem_r_data,
    input  wire             mem_r_last,
    input  wire             mem_r_err,

    // MEMORY PORT, WRITE
    output wire                 mem_aw_valid,
    input  wire                 mem_aw_ready,
    output wire [          2:0] mem_aw_id,
    output wire [         31:0] mem_aw_addr,
    output wire [          3:0] mem_aw_len,
    output wire                 mem_w_valid,
    input  wire                 mem_w_ready,
    output wire [    BUS_W-1:0] mem_w_data,
    output wire [BUS_BYTES-1:0] mem_w_strb,
    output wire                 mem_w_last,
    input  wire                 mem_b_valid,
    output wire                 mem_b_ready,
    input  wire [          2:0] mem_b_id,
    input  wire                 mem_b_err,

    // BUS ADAPTER CLOCK
    input  wire bus_busy,
    output wire clk_bus,

    // POOLED-VECTOR STREAM PORT
    output wire                vec_valid,
    input  wire                vec_ready,
    output wire [LANES*32-1:0] vec_data,
    output wire                vec_last,
    output wire [        15:0] vec_bag,
    output wire [         7:0] vec_dim,
    output wire                vec_cut,
    input  wire                vec_busy,
    input  wire                vec_owed,
    output wire                clk_vec,

    // GRADIENT STREAM PORT
    output wire                gs_go,
    output wire                gs_stop,
    output wire [         7:0] gs_dim,
    output wire [        15:0] gs_start,
    output wire [        15:0] gs_bags,
    output wire                gs_flush,
    input  wire                gs_valid,
    output wire                gs_ready,
    input  wire [LANES*32-1:0] gs_data,
    input  wire                gs_last,
    input  wire [        15:0] gs_bag,
    input  wire                gs_err,
    input  wire [        15:0] gs_err_bag,
    input  wire                gs_busy,
    input  wire                gs_done,
    output wire                clk_gs,

    // INTERRUPTS
    output wire irq_done,
    output wire irq_error,

    // Q-CHANNEL
    input  wire qreq_n,
    output wire qaccept_n,
    output wire qdeny,
    output wire qactive
);

  `include "ldm_defs.vh"

  localparam integer NRC = LDM_NRC;
  localparam integer NWC = LDM_NWC;
  localparam integer NGATE = 14;
  localparam integer KEY_LANES = BUS_BYTES / 4;

  // JOBS OF THE BUILD
  // Both builds run every job.
  localparam [15:0] JOBS_ALL = (16'd1 << LDM_OP_GATHER) | (16'd1 << LDM_OP_BACKWARD) |
      (16'd1 << LDM_OP_UPDATE) | (16'd1 << LDM_OP_SELECT_PACK) | (16'd1 << LDM_OP_FENCE) |
      (16'd1 << LDM_OP_MERGE);
  localparam [15:0] JOBS_LB = JOBS_ALL;
  localparam [15:0] JOBS = (ELEM_FMT == LDM_FMT_INT16) ? JOBS_ALL : JOBS_LB;
  localparam TRAIN_BUILT = JOBS[LDM_OP_BACKWARD];
  // MERGE runs on the delta unit, so the decoder is built with the selection units.
  localparam SELECT_BUILT = JOBS[LDM_OP_SELECT_PACK] || JOBS[LDM_OP_MERGE];

  // GATED CLOCKS
  wire                    clk_regs;
  wire                    clk_cmd;
  wire                    clk_idx;
  wire                    clk_pool;
  wire                    clk_gather;
  wire                    clk_wr;
  wire                    clk_dfb;
  wire                    clk_topk;
  wire                    clk_pkt;
  wire                    clk_upq;
  wire                    clk_gacc;
  wire                    clk_opt;
  wire                    clk_dnl;

  // CONFIGURATION FROM REGISTERS
  wire                    cfg_enable;
  wire [            31:0] cfg_cmd_base;
  wire [             3:0] cfg_cmd_log;
  wire [            15:0] cfg_cmd_prod;
  wire [            31:0] cfg_tdesc_base;
  wire                    cfg_abort;
  wire                    cfg_resume;
  wire                    cfg_flush_end;
  wire                    cfg_doorbell;
  wire [            31:0] cfg_upq_base;
  wire [            12:0] cfg_upq_slot;
  wire [             3:0] cfg_upq_log;
  wire [            15:0] cfg_upq_cons;
  wire [            31:0] cfg_upq_paddr;

  // STATUS TO REGISTERS
  wire                    st_busy;
  wire                    st_live;
  wire                    st_halted;
  wire                    st_fence;
  wire                    st_flush;
  wire [             3:0] st_op;
  wire [            15:0] st_cmd_cons;
  wire [            15:0] st_upq_prod;
  wire                    st_pending;
  wire [             7:0] st_err_code;
  wire [            31:0] st_err_tag;
  wire [            31:0] st_err_addr;
  wire [            15:0] st_err_count;
  wire                    irq_set_done;
  wire                    irq_set_error;
  wire                    irq_pending;

  // JOB CONTEXT
  wire                    job_go;
  wire [             3:0] job_op;
  wire [           511:0] job_desc;
  wire [           511:0] job_tdesc;
  wire                    job_abort;
  wire                    job_stop;
  wire                    job_failed;
  wire [         NRC-1:0] job_rd_active;

  // UNIT REPORTS
  wire                    idx_done;
  wire                    idx_fail;
  wire [             7:0] idx_code;
  wire [            23:0] idx_item;
  wire [            31:0] idx_addr;
  wire                    dd_done;
  wire                    dd_fail;
  wire [             7:0] dd_code;
  wire [            23:0] dd_item;
  wire                    gacc_done;
  wire                    gacc_fail;
  wire [            23:0] gacc_item;
  wire [            31:0] gacc_addr;
  wire                    opt_done;
  wire                    opt_fail;
  wire [             7:0] opt_code;
  wire [            23:0] opt_item;
  wire [            31:0] opt_addr;
  wire [             3:0] opt_client;
  wire                    pool_done;
  wire                    pool_fail;
  wire [             7:0] pool_code;
  wire [            23:0] pool_item;
  wire [            31:0] pool_addr;
  wire [            15:0] pool_count;
  wire                    dfb_done;
  wire                    dfb_fail;
  wire [             7:0] dfb_code;
  wire [            23:0] dfb_item;
  wire [            31:0] dfb_addr;
  wire [             3:0] dfb_client;
  wire [            20:0] dfb_nan;
  wire                    topk_done;
  wire                    topk_fail;
  wire [             7:0] topk_code;
  wire [            23:0] topk_item;
  wire [             2:0] topk_passes;
  wire                    pkt_done;
  wire                    upq_done;
  wire [            15:0] upq_count;
  wire                    dnl_done;
  wire                    dnl_fail;
  wire [             7:0] dnl_code;
  wire [            23:0] dnl_item;
  wire [            31:0] dnl_addr;
  wire [             3:0] dnl_client;
  wire [             7:0] dnl_reason;
  wire [            20:0] dnl_count;

  // WRITE ENGINE ERROR CAPTURE
  wire                    wr_err_clear;
  wire                    wr_err_valid;
  wire [            27:0] wr_err_tag;
  wire [            31:0] wr_err_addr;
  wire [            15:0] wr_err_count;

  // READ CLIENTS
  wire [         NRC-1:0] rd_req_valid;
  wire [         NRC-1:0] rd_req_ready;
  wire [      NRC*32-1:0] rd_req_addr;
  wire [       NRC*9-1:0] rd_req_bytes;
  wire [         NRC-1:0] rd_rsp_valid;
  wire [         NRC-1:0] rd_rsp_ready;
  wire [   NRC*BUS_W-1:0] rd_rsp_data;
  wire [         NRC-1:0] rd_rsp_last;
  wire [         NRC-1:0] rd_rsp_err;

  // WRITE CLIENTS
  wire [         NWC-1:0] wr_req_valid;
  wire [         NWC-1:0] wr_req_ready;
  wire [      NWC*32-1:0] wr_req_addr;
  wire [       NWC*9-1:0] wr_req_bytes;
  wire [      NWC*24-1:0] wr_req_item;
  wire [         NWC-1:0] wr_req_word_item;
  wire [       NWC*8-1:0] wr_req_row_elem;
  wire [       NWC*8-1:0] wr_req_row_dim;
  wire [         NWC-1:0] wr_req_more;
  wire [         NWC-1:0] wr_req_barrier;
  wire [         NWC-1:0] wr_dat_valid;
  wire [         NWC-1:0] wr_dat_ready;
  wire [   NWC*BUS_W-1:0] wr_dat_data;
  wire [         NWC-1:0] wr_dat_last;
  wire [         NWC-1:0] wr_ack_valid;
  wire [         NWC-1:0] wr_ack_err;
  wire [         NWC-1:0] wr_ack_drop;

  // HAZARD TABLE
  wire [    LDM_NHAZ-1:0] haz_valid;
  wire [ LDM_NHAZ*32-1:0] haz_lo;
  wire [ LDM_NHAZ*32-1:0] haz_hi;
  wire [    LDM_NHAZ-1:0] haz_next;
  wire [            31:0] haz_next_lo;
  wire [            31:0] haz_next_hi;

  // LOOKUP STREAM, INDEX FETCH TO POOLING
  wire                    lk_valid;
  wire                    lk_ready;
  wire [            15:0] lk_weight;
  wire [             5:0] lk_count;
  wire                    lk_first;
  wire                    lk_last;
  wire                    lk_empty;
  wire                    lk_end;
  wire [            15:0] lk_bag;
  wire [            23:0] lk_pos;
  wire [            31:0] lk_addr;

  // SLOT PIPELINE CHANNELS
  wire                    gq_valid;
  wire                    gq_ready;
  wire [            15:0] gq_bag;
  wire                    gr_valid;
  wire                    gr_err;
  wire                    so_valid;
  wire                    so_ready;
  wire                    so_kind;
  wire [             7:0] so_slot;
  wire [            15:0] so_row;
  wire                    so_first;
  wire                    so_flush;
  wire [            15:0] so_weight;
  wire [             5:0] so_count;
  wire [            15:0] so_bag;
  wire [             4:0] so_pos;
  wire                    so_last;
  wire                    so_end;
  wire                    ro_valid;
  wire                    ro_ready;
  wire [            15:0] ro_row;
  wire [             7:0] ro_slot;
  wire [    LANES*32-1:0] ro_data;
  wire                    ro_first;
  wire                    ro_last;
  wire                    ro_flush;
  wire                    ro_end;
  wire                    sf_valid;
  wire [             7:0] sf_slot;
  wire                    sf_ok;

  // SLOT BUFFER STATUS
  wire [            15:0] dd_count;
  wire [             4:0] dd_lookup;
  wire                    dd_slots_busy;
  wire [             2:0] dd_table;
  wire                    dd_table_valid;

  // KEY STREAM, DELTA UNIT TO SELECTION
  wire                    kv_valid;
  wire                    kv_ready;
  wire                    kv_end;
  wire [             2:0] kv_pass;
  wire                    kv_last;
  wire [   KEY_LANES-1:0] kv_mask;
  wire [            20:0] kv_index;
  wire [KEY_LANES*32-1:0] kv_key;
  wire [KEY_LANES*32-1:0] kv_acc;
  wire [             2:0] tk_granted;
  wire                    tk_final_known;
  wire [             2:0] tk_final;

  // SELECTED-ELEMENT STREAM
  wire                    se_valid;
  wire                    se_ready;
  wire [            20:0] se_index;
  wire [            31:0] se_acc;
  wire                    se_end;

  // MERGE ENTRIES, DOWNLINK DECODER TO DELTA UNIT
  wire                    ent_start;
  wire                    ent_valid;
  wire                    ent_ready;
  wire                    ent_end;
  wire [            20:0] ent_index;
  wire [            31:0] ent_value;

  // UPLOAD SLOTS, PACKETIZER TO UPLOAD QUEUE
  wire                    upq_grant_valid;
  wire                    pkt_grant_ready;
  wire [            31:0] upq_grant_addr;
  wire                    pkt_commit_valid;
  wire                    upq_commit_ready;
  wire                    pkt_commit_end;
  wire                    upq_full;

  // BUSY AND IDLE
  wire                    cmd_busy;
  wire                    idx_busy;
  wire                    pool_busy;
  wire                    pool_unit_busy;
  wire                    gather_busy;
  wire                    wr_busy;
  wire                    dfb_busy;
  wire                    topk_busy;
  wire                    pkt_busy;
  wire                    upq_busy;
  wire                    gacc_busy;
  wire                    gacc_unit_busy;
  wire                    opt_busy;
  wire                    dnl_busy;
  wire                    regs_busy;
  wire                    idx_ram_sel;
  wire                    pool_ram_sel;
  wire                    gather_ram_sel;
  wire                    dfb_ram_sel;
  wire                    topk_ram_sel;
  wire                    pkt_ram_sel;
  wire                    gacc_ram_sel;
  wire                    opt_ram_sel;
  wire                    q_stopped;

  // TEST OBSERVATION
  wire [       NGATE-1:0] core_gate_en;
  wire                    core_sram_sel_any;

  assign core_sram_sel_any = idx_ram_sel | pool_ram_sel | gather_ram_sel | dfb_ram_sel |
      topk_ram_sel | pkt_ram_sel | gacc_ram_sel | opt_ram_sel;

  // PUBLICATION
  // The command processor issues a SELECT_PACK status block once the write
  // engine has taken the producer index write, which carries the barrier.

  // POWER CONTROLLER
  ldm_pwr #(
      .NGATE(NGATE)
  ) u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .rg_sel     (rg_sel),
      .regs_busy  (regs_busy),
      .cmd_busy   (cmd_busy),
      .cmd_wake   (cfg_doorbell | cfg_abort | cfg_resume | cfg_flush_end | st_pending),
      .job_active (st_busy),
      .job_live   (st_live),
      .live_op    (st_op),
      .idx_busy   (idx_busy),
      .pool_busy  (pool_busy),
      .gather_busy(gather_busy),
      .wr_busy    (wr_busy),
      .dfb_busy   (dfb_busy),
      .topk_busy  (topk_busy),
      .pkt_busy   (pkt_busy),
      .upq_busy   (upq_busy),
      .gacc_busy  (gacc_busy),
      .opt_busy   (opt_busy),
      .dnl_busy   (dnl_busy),
      .bus_busy   (bus_busy),
      .st_halted  (st_halted),
      .st_flush   (st_flush),
      .st_pending (st_pending),
      .irq_pending(irq_pending),
      .slots_busy (dd_slots_busy),
      .qreq_n     (qreq_n),
      .qaccept_n  (qaccept_n),
      .qdeny      (qdeny),
      .qactive    (qactive),
      .q_stopped  (q_stopped),
      .clk_regs   (clk_regs),
      .clk_cmd    (clk_cmd),
      .clk_idx    (clk_idx),
      .clk_pool   (clk_pool),
      .clk_gather (clk_gather),
      .clk_wr     (clk_wr),
      .clk_bus    (clk_bus),
      .clk_dfb    (clk_dfb),
      .clk_topk   (clk_topk),
      .clk_pkt    (clk_pkt),
      .clk_upq    (clk_upq),
      .clk_gacc   (clk_gacc),
      .clk_opt    (clk_opt),
      .clk_dnl    (clk_dnl),
      .gate_en    (core_gate_en)
  );

  // REGISTER BLOCK
  ldm_regs #(
      .ELEM_FMT (ELEM_FMT),
      .LANES    (LANES),
      .BUS_BYTES(BUS_BYTES)
  ) u_regs (
      .clk           (clk_regs),
      .rst_n         (rst_n),
      .rg_valid      (rg_valid),
      .rg_write      (rg_write),
      .rg_addr       (rg_addr),
      .rg_wdata      (rg_wdata),
      .rg_wstrb      (rg_wstrb),
      .rg_done       (rg_done),
      .rg_rdata      (rg_rdata),
      .rg_err        (rg_err),
      .cfg_enable    (cfg_enable),
      .cfg_cmd_base  (cfg_cmd_base),
      .cfg_cmd_log   (cfg_cmd_log),
      .cfg_cmd_prod  (cfg_cmd_prod),
      .cfg_tdesc_base(cfg_tdesc_base),
      .cfg_abort     (cfg_abort),
      .cfg_resume    (cfg_resume),
      .cfg_flush_end (cfg_flush_end),
      .cfg_doorbell  (cfg_doorbell),
      .cfg_upq_base  (cfg_upq_base),
      .cfg_upq_slot  (cfg_upq_slot),
      .cfg_upq_log   (cfg_upq_log),
      .cfg_upq_cons  (cfg_upq_cons),
      .cfg_upq_paddr (cfg_upq_paddr),
      .st_busy       (st_busy),
      .st_halted     (st_halted),
      .st_qstop      (q_stopped),
      .st_fence      (st_fence),
      .st_slots      (dd_slots_busy),
      .st_flush      (st_flush),
      .st_op         (st_op),
      .st_cmd_cons   (st_cmd_cons),
      .st_upq_prod   (st_upq_prod),
      .st_err_code   (st_err_code),
      .st_err_tag    (st_err_tag),
      .st_err_addr   (st_err_addr),
      .st_err_count  (st_err_count),
      .irq_set_done  (irq_set_done),
      .irq_set_error (irq_set_error),
      .irq_done      (irq_done),
      .irq_error     (irq_error),
      .irq_pending   (irq_pending),
      .regs_busy     (regs_busy)
  );

  // COMMAND PROCESSOR
  ldm_cmd #(
      .BUS_W(BUS_W),
      .NRC  (NRC),
      .JOBS (JOBS)
  ) u_cmd (
      .clk           (clk_cmd),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_cmd_base  (cfg_cmd_base),
      .cfg_cmd_log   (cfg_cmd_log),
      .cfg_cmd_prod  (cfg_cmd_prod),
      .cfg_tdesc_base(cfg_tdesc_base),
      .cfg_upq_slot  (cfg_upq_slot),
      .cfg_abort     (cfg_abort),
      .cfg_resume    (cfg_resume),
      .cfg_flush_end (cfg_flush_end),
      .q_stopped     (q_stopped),
      .st_busy       (st_busy),
      .st_live       (st_live),
      .st_halted     (st_halted),
      .st_fence      (st_fence),
      .st_flush      (st_flush),
      .st_op         (st_op),
      .st_cmd_cons   (st_cmd_cons),
      .st_pending    (st_pending),
      .st_err_code   (st_err_code),
      .st_err_tag    (st_err_tag),
      .st_err_addr   (st_err_addr),
      .st_err_count  (st_err_count),
      .irq_set_done  (irq_set_done),
      .irq_set_error (irq_set_error),
      .rc_req_valid  (rd_req_valid[LDM_RC_CMD]),
      .rc_req_ready  (rd_req_ready[LDM_RC_CMD]),
      .rc_req_addr   (rd_req_addr[LDM_RC_CMD*32+:32]),
      .rc_req_bytes  (rd_req_bytes[LDM_RC_CMD*9+:9]),
      .rc_rsp_valid  (rd_rsp_valid[LDM_RC_CMD]),
      .rc_rsp_ready  (rd_rsp_ready[LDM_RC_CMD]),
      .rc_rsp_data   (rd_rsp_data[LDM_RC_CMD*BUS_W+:BUS_W]),
      .rc_rsp_last   (rd_rsp_last[LDM_RC_CMD]),
      .rc_rsp_err    (rd_rsp_err[LDM_RC_CMD]),
      .wc_req_valid  (wr_req_valid[LDM_WC_CMD]),
      .wc_req_ready  (wr_req_ready[LDM_WC_CMD]),
      .wc_req_addr   (wr_req_addr[LDM_WC_CMD*32+:32]),
      .wc_req_bytes  (wr_req_bytes[LDM_WC_CMD*9+:9]),
      .wc_req_item   (wr_req_item[LDM_WC_CMD*24+:24]),
      .wc_req_more   (wr_req_more[LDM_WC_CMD]),
      .wc_req_barrier(wr_req_barrier[LDM_WC_CMD]),
      .wc_dat_valid  (wr_dat_valid[LDM_WC_CMD]),
      .wc_dat_ready  (wr_dat_ready[LDM_WC_CMD]),
      .wc_dat_data   (wr_dat_data[LDM_WC_CMD*BUS_W+:BUS_W]),
      .wc_dat_last   (wr_dat_last[LDM_WC_CMD]),
      .wc_ack_valid  (wr_ack_valid[LDM_WC_CMD]),
      .wc_ack_err    (wr_ack_err[LDM_WC_CMD]),
      .job_go        (job_go),
      .job_op        (job_op),
      .job_desc      (job_desc),
      .job_tdesc     (job_tdesc),
      .job_abort     (job_abort),
      .job_stop      (job_stop),
      .job_rd_active (job_rd_active),
      .job_failed    (job_failed),
      .idx_done      (idx_done),
      .idx_fail      (idx_fail),
      .idx_code      (idx_code),
      .idx_item      (idx_item),
      .idx_addr      (idx_addr),
      .dd_done       (dd_done),
      .dd_fail       (dd_fail),
      .dd_code       (dd_code),
      .dd_item       (dd_item),
      .gacc_done     (gacc_done),
      .gacc_fail     (gacc_fail),
      .gacc_item     (gacc_item),
      .gacc_addr     (gacc_addr),
      .gr_fail       ((gr_valid && gr_err) || gs_err),
      .gr_stream     (gs_err),
      .opt_done      (opt_done),
      .opt_fail      (opt_fail),
      .opt_code      (opt_code),
      .opt_item      (opt_item),
      .opt_addr      (opt_addr),
      .opt_client    (opt_client),
      .pool_done     (pool_done),
      .pool_fail     (pool_fail),
      .pool_code     (pool_code),
      .pool_item     (pool_item),
      .pool_addr     (pool_addr),
      .pool_count    (pool_count),
      .dfb_done      (dfb_done),
      .dfb_fail      (dfb_fail),
      .dfb_code      (dfb_code),
      .dfb_item      (dfb_item),
      .dfb_addr      (dfb_addr),
      .dfb_client    (dfb_client),
      .dfb_nan       (dfb_nan),
      .dnl_done      (dnl_done),
      .dnl_fail      (dnl_fail),
      .dnl_code      (dnl_code),
      .dnl_item      (dnl_item),
      .dnl_addr      (dnl_addr),
      .dnl_client    (dnl_client),
      .dnl_reason    (dnl_reason),
      .dnl_count     (dnl_count),
      .topk_done     (topk_done),
      .topk_fail     (topk_fail),
      .topk_code     (topk_code),
      .topk_item     (topk_item),
      .topk_passes   (topk_passes),
      .pkt_done      (pkt_done),
      .upq_done      (upq_done),
      .upq_count     (upq_count),
      .dd_count      (dd_count),
      .dd_lookup     (dd_lookup),
      .dd_table      (dd_table),
      .dd_table_valid(dd_table_valid),
      .wr_err_clear  (wr_err_clear),
      .wr_err_valid  (wr_err_valid),
      .wr_err_tag    (wr_err_tag),
      .wr_err_addr   (wr_err_addr),
      .wr_err_count  (wr_err_count),
      .vec_owed      (vec_owed),
      .gather_busy   (gather_busy),
      .wr_busy       (wr_busy),
      .cmd_busy      (cmd_busy)
  );

  // INDEX FETCHER AND DEDUPLICATOR
  ldm_idx #(
      .BUS_W(BUS_W)
  ) u_idx (
      .clk           (clk_idx),
      .rst_n         (rst_n),
      .job_go        (job_go),
      .job_op        (job_op),
      .job_desc      (job_desc),
      .job_tdesc     (job_tdesc),
      .job_abort     (job_abort),
      .job_stop      (job_stop),
      .bag_req_valid (rd_req_valid[LDM_RC_BAG]),
      .bag_req_ready (rd_req_ready[LDM_RC_BAG]),
      .bag_req_addr  (rd_req_addr[LDM_RC_BAG*32+:32]),
      .bag_req_bytes (rd_req_bytes[LDM_RC_BAG*9+:9]),
      .bag_rsp_valid (rd_rsp_valid[LDM_RC_BAG]),
      .bag_rsp_ready (rd_rsp_ready[LDM_RC_BAG]),
      .bag_rsp_data  (rd_rsp_data[LDM_RC_BAG*BUS_W+:BUS_W]),
      .bag_rsp_last  (rd_rsp_last[LDM_RC_BAG]),
      .bag_rsp_err   (rd_rsp_err[LDM_RC_BAG]),
      .row_req_valid (rd_req_valid[LDM_RC_ROW]),
      .row_req_ready (rd_req_ready[LDM_RC_ROW]),
      .row_req_addr  (rd_req_addr[LDM_RC_ROW*32+:32]),
      .row_req_bytes (rd_req_bytes[LDM_RC_ROW*9+:9]),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_weight     (lk_weight),
      .lk_count      (lk_count),
      .lk_first      (lk_first),
      .lk_last       (lk_last),
      .lk_empty      (lk_empty),
      .lk_end        (lk_end),
      .lk_bag        (lk_bag),
      .lk_pos        (lk_pos),
      .lk_addr       (lk_addr),
      .gq_valid      (gq_valid),
      .gq_ready      (gq_ready),
      .gq_bag        (gq_bag),
      .gr_valid      (gr_valid),
      .gr_err        (gr_err),
      .so_valid      (so_valid),
      .so_ready      (so_ready),
      .so_kind       (so_kind),
      .so_slot       (so_slot),
      .so_row        (so_row),
      .so_first      (so_first),
      .so_flush      (so_flush),
      .so_weight     (so_weight),
      .so_count      (so_count),
      .so_bag        (so_bag),
      .so_pos        (so_pos),
      .so_last       (so_last),
      .so_end        (so_end),
      .sf_valid      (sf_valid),
      .sf_slot       (sf_slot),
      .sf_ok         (sf_ok),
      .dd_count      (dd_count),
      .dd_lookup     (dd_lookup),
      .dd_slots_busy (dd_slots_busy),
      .dd_table      (dd_table),
      .dd_table_valid(dd_table_valid),
      .idx_done      (idx_done),
      .idx_fail      (idx_fail),
      .idx_code      (idx_code),
      .idx_item      (idx_item),
      .idx_addr      (idx_addr),
      .dd_done       (dd_done),
      .dd_fail       (dd_fail),
      .dd_code       (dd_code),
      .dd_item       (dd_item),
      .idx_busy      (idx_busy),
      .idx_ram_sel   (idx_ram_sel)
  );

  // TRAINING UNITS
  generate
    if (TRAIN_BUILT) begin : g_train
      // GRADIENT ACCUMULATOR
      ldm_gacc #(
          .ELEM_FMT(ELEM_FMT),
          .LANES   (LANES),
          .BUS_W   (BUS_W)
      ) u_gacc (
          .clk           (clk_gacc),
          .rst_n         (rst_n),
          .job_go        (job_go),
          .job_op        (job_op),
          .job_desc      (job_desc),
          .job_tdesc     (job_tdesc),
          .job_abort     (job_abort),
          .job_stop      (job_stop),
          .job_failed    (job_failed),
          .grad_req_valid(rd_req_valid[LDM_RC_GRAD]),
          .grad_req_ready(rd_req_ready[LDM_RC_GRAD]),
          .grad_req_addr (rd_req_addr[LDM_RC_GRAD*32+:32]),
          .grad_req_bytes(rd_req_bytes[LDM_RC_GRAD*9+:9]),
          .grad_rsp_valid(rd_rsp_valid[LDM_RC_GRAD]),
          .grad_rsp_ready(rd_rsp_ready[LDM_RC_GRAD]),
          .grad_rsp_data (rd_rsp_data[LDM_RC_GRAD*BUS_W+:BUS_W]),
          .grad_rsp_last (rd_rsp_last[LDM_RC_GRAD]),
          .grad_rsp_err  (rd_rsp_err[LDM_RC_GRAD]),
          .gs_go         (gs_go),
          .gs_stop       (gs_stop),
          .gs_dim        (gs_dim),
          .gs_start      (gs_start),
          .gs_bags       (gs_bags),
          .gs_valid      (gs_valid),
          .gs_ready      (gs_ready),
          .gs_data       (gs_data),
          .gs_last       (gs_last),
          .gs_bag        (gs_bag),
          .gs_err        (gs_err),
          .gs_err_bag    (gs_err_bag),
          .gs_busy       (gs_busy),
          .gs_done       (gs_done),
          .gq_valid      (gq_valid),
          .gq_ready      (gq_ready),
          .gq_bag        (gq_bag),
          .gr_valid      (gr_valid),
          .gr_err        (gr_err),
          .so_valid      (so_valid),
          .so_ready      (so_ready),
          .so_kind       (so_kind),
          .so_slot       (so_slot),
          .so_row        (so_row),
          .so_first      (so_first),
          .so_flush      (so_flush),
          .so_weight     (so_weight),
          .so_count      (so_count),
          .so_bag        (so_bag),
          .so_pos        (so_pos),
          .so_last       (so_last),
          .so_end        (so_end),
          .ro_valid      (ro_valid),
          .ro_ready      (ro_ready),
          .ro_row        (ro_row),
          .ro_slot       (ro_slot),
          .ro_data       (ro_data),
          .ro_first      (ro_first),
          .ro_last       (ro_last),
          .ro_flush      (ro_flush),
          .ro_end        (ro_end),
          .gacc_done     (gacc_done),
          .gacc_fail     (gacc_fail),
          .gacc_item     (gacc_item),
          .gacc_addr     (gacc_addr),
          .gacc_busy     (gacc_unit_busy),
          .gacc_ram_sel  (gacc_ram_sel)
      );

      // OPTIMIZER
      ldm_opt #(
          .ELEM_FMT(ELEM_FMT),
          .LANES   (LANES),
          .BUS_W   (BUS_W)
      ) u_opt (
          .clk                (clk_opt),
          .rst_n              (rst_n),
          .job_go             (job_go),
          .job_op             (job_op),
          .job_desc           (job_desc),
          .job_tdesc          (job_tdesc),
          .job_abort          (job_abort),
          .job_stop           (job_stop),
          .ro_valid           (ro_valid),
          .ro_ready           (ro_ready),
          .ro_row             (ro_row),
          .ro_slot            (ro_slot),
          .ro_data            (ro_data),
          .ro_first           (ro_first),
          .ro_last            (ro_last),
          .ro_flush           (ro_flush),
          .ro_end             (ro_end),
          .sf_valid           (sf_valid),
          .sf_slot            (sf_slot),
          .sf_ok              (sf_ok),
          .orow_req_valid     (rd_req_valid[LDM_RC_OROW]),
          .orow_req_ready     (rd_req_ready[LDM_RC_OROW]),
          .orow_req_addr      (rd_req_addr[LDM_RC_OROW*32+:32]),
          .orow_req_bytes     (rd_req_bytes[LDM_RC_OROW*9+:9]),
          .orow_rsp_valid     (rd_rsp_valid[LDM_RC_OROW]),
          .orow_rsp_ready     (rd_rsp_ready[LDM_RC_OROW]),
          .orow_rsp_data      (rd_rsp_data[LDM_RC_OROW*BUS_W+:BUS_W]),
          .orow_rsp_last      (rd_rsp_last[LDM_RC_OROW]),
          .orow_rsp_err       (rd_rsp_err[LDM_RC_OROW]),
          .ostate_req_valid   (rd_req_valid[LDM_RC_OSTATE]),
          .ostate_req_ready   (rd_req_ready[LDM_RC_OSTATE]),
          .ostate_req_addr    (rd_req_addr[LDM_RC_OSTATE*32+:32]),
          .ostate_req_bytes   (rd_req_bytes[LDM_RC_OSTATE*9+:9]),
          .ostate_rsp_valid   (rd_rsp_valid[LDM_RC_OSTATE]),
          .ostate_rsp_ready   (rd_rsp_ready[LDM_RC_OSTATE]),
          .ostate_rsp_data    (rd_rsp_data[LDM_RC_OSTATE*BUS_W+:BUS_W]),
          .ostate_rsp_last    (rd_rsp_last[LDM_RC_OSTATE]),
          .ostate_rsp_err     (rd_rsp_err[LDM_RC_OSTATE]),
          .orow_wreq_valid    (wr_req_valid[LDM_WC_OROW]),
          .orow_wreq_ready    (wr_req_ready[LDM_WC_OROW]),
          .orow_wreq_addr     (wr_req_addr[LDM_WC_OROW*32+:32]),
          .orow_wreq_bytes    (wr_req_bytes[LDM_WC_OROW*9+:9]),
          .orow_wreq_item     (wr_req_item[LDM_WC_OROW*24+:24]),
          .orow_wreq_more     (wr_req_more[LDM_WC_OROW]),
          .orow_wreq_barrier  (wr_req_barrier[LDM_WC_OROW]),
          .orow_wdat_valid    (wr_dat_valid[LDM_WC_OROW]),
          .orow_wdat_ready    (wr_dat_ready[LDM_WC_OROW]),
          .orow_wdat_data     (wr_dat_data[LDM_WC_OROW*BUS_W+:BUS_W]),
          .orow_wdat_last     (wr_dat_last[LDM_WC_OROW]),
          .orow_wack_valid    (wr_ack_valid[LDM_WC_OROW]),
          .orow_wack_err      (wr_ack_err[LDM_WC_OROW]),
          .orow_wack_drop     (wr_ack_drop[LDM_WC_OROW]),
          .ostate_wreq_valid  (wr_req_valid[LDM_WC_OSTATE]),
          .ostate_wreq_ready  (wr_req_ready[LDM_WC_OSTATE]),
          .ostate_wreq_addr   (wr_req_addr[LDM_WC_OSTATE*32+:32]),
          .ostate_wreq_bytes  (wr_req_bytes[LDM_WC_OSTATE*9+:9]),
          .ostate_wreq_item   (wr_req_item[LDM_WC_OSTATE*24+:24]),
          .ostate_wreq_more   (wr_req_more[LDM_WC_OSTATE]),
          .ostate_wreq_barrier(wr_req_barrier[LDM_WC_OSTATE]),
          .ostate_wdat_valid  (wr_dat_valid[LDM_WC_OSTATE]),
          .ostate_wdat_ready  (wr_dat_ready[LDM_WC_OSTATE]),
          .ostate_wdat_data   (wr_dat_data[LDM_WC_OSTATE*BUS_W+:BUS_W]),
          .ostate_wdat_last   (wr_dat_last[LDM_WC_OSTATE]),
          .ostate_wack_valid  (wr_ack_valid[LDM_WC_OSTATE]),
          .ostate_wack_err    (wr_ack_err[LDM_WC_OSTATE]),
          .ostate_wack_drop   (wr_ack_drop[LDM_WC_OSTATE]),
          .wr_err_valid       (wr_err_valid),
          .wr_err_tag         (wr_err_tag),
          .opt_done           (opt_done),
          .opt_fail           (opt_fail),
          .opt_code           (opt_code),
          .opt_item           (opt_item),
          .opt_addr           (opt_addr),
          .opt_client         (opt_client),
          .opt_busy           (opt_busy),
          .opt_ram_sel        (opt_ram_sel)
      );
    end else begin : g_no_train
      assign rd_req_valid[LDM_RC_GRAD]               = 1'b0;
      assign rd_req_addr[LDM_RC_GRAD*32+:32]         = 32'd0;
      assign rd_req_bytes[LDM_RC_GRAD*9+:9]          = 9'd0;
      assign rd_rsp_ready[LDM_RC_GRAD]               = 1'b0;
      assign rd_req_valid[LDM_RC_OROW]               = 1'b0;
      assign rd_req_addr[LDM_RC_OROW*32+:32]         = 32'd0;
      assign rd_req_bytes[LDM_RC_OROW*9+:9]          = 9'd0;
      assign rd_rsp_ready[LDM_RC_OROW]               = 1'b0;
      assign rd_req_valid[LDM_RC_OSTATE]             = 1'b0;
      assign rd_req_addr[LDM_RC_OSTATE*32+:32]       = 32'd0;
      assign rd_req_bytes[LDM_RC_OSTATE*9+:9]        = 9'd0;
      assign rd_rsp_ready[LDM_RC_OSTATE]             = 1'b0;
      assign wr_req_valid[LDM_WC_OROW]               = 1'b0;
      assign wr_req_addr[LDM_WC_OROW*32+:32]         = 32'd0;
      assign wr_req_bytes[LDM_WC_OROW*9+:9]          = 9'd0;
      assign wr_req_item[LDM_WC_OROW*24+:24]         = 24'd0;
      assign wr_req_more[LDM_WC_OROW]                = 1'b0;
      assign wr_req_barrier[LDM_WC_OROW]             = 1'b0;
      assign wr_dat_valid[LDM_WC_OROW]               = 1'b0;
      assign wr_dat_data[LDM_WC_OROW*BUS_W+:BUS_W]   = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_OROW]                = 1'b0;
      assign wr_req_valid[LDM_WC_OSTATE]             = 1'b0;
      assign wr_req_addr[LDM_WC_OSTATE*32+:32]       = 32'd0;
      assign wr_req_bytes[LDM_WC_OSTATE*9+:9]        = 9'd0;
      assign wr_req_item[LDM_WC_OSTATE*24+:24]       = 24'd0;
      assign wr_req_more[LDM_WC_OSTATE]              = 1'b0;
      assign wr_req_barrier[LDM_WC_OSTATE]           = 1'b0;
      assign wr_dat_valid[LDM_WC_OSTATE]             = 1'b0;
      assign wr_dat_data[LDM_WC_OSTATE*BUS_W+:BUS_W] = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_OSTATE]              = 1'b0;
      assign gq_ready                                = 1'b0;
      assign gr_valid                                = 1'b0;
      assign gr_err                                  = 1'b0;
      assign so_ready                                = 1'b0;
      assign ro_valid                                = 1'b0;
      assign ro_ready                                = 1'b0;
      assign ro_row                                  = 16'd0;
      assign ro_slot                                 = 8'd0;
      assign ro_data                                 = {(LANES * 32) {1'b0}};
      assign ro_first                                = 1'b0;
      assign ro_last                                 = 1'b0;
      assign ro_flush                                = 1'b0;
      assign ro_end                                  = 1'b0;
      assign sf_valid                                = 1'b0;
      assign sf_slot                                 = 8'd0;
      assign sf_ok                                   = 1'b0;
      assign gacc_done                               = 1'b0;
      assign gacc_fail                               = 1'b0;
      assign gacc_item                               = 24'd0;
      assign gacc_addr                               = 32'd0;
      assign gacc_unit_busy                          = 1'b0;
      assign gs_go                                   = 1'b0;
      assign gs_stop                                 = 1'b0;
      assign gs_dim                                  = 8'd0;
      assign gs_start                                = 16'd0;
      assign gs_bags                                 = 16'd0;
      assign gs_ready                                = 1'b0;
      assign gacc_ram_sel                            = 1'b0;
      assign opt_done                                = 1'b0;
      assign opt_fail                                = 1'b0;
      assign opt_code                                = LDM_ST_OK;
      assign opt_item                                = 24'd0;
      assign opt_addr                                = 32'd0;
      assign opt_client                              = 4'd0;
      assign opt_busy                                = 1'b0;
      assign opt_ram_sel                             = 1'b0;

      // The deduplicator offers no slot work, because no training job starts.
      wire unused_slot_channels = &{
        1'b0,
        gq_valid,
        gq_bag,
        so_valid,
        so_kind,
        so_slot,
        so_row,
        so_first,
        so_flush,
        so_weight,
        so_count,
        so_bag,
        so_pos,
        so_last,
        so_end,
        ro_valid,
        ro_ready,
        ro_row,
        ro_slot,
        ro_data,
        ro_first,
        ro_last,
        ro_flush,
        ro_end,
        wr_ack_drop[LDM_WC_OROW],
        wr_ack_drop[LDM_WC_OSTATE],
        gs_valid,
        gs_data,
        gs_last,
        gs_bag,
        gs_err_bag,
        gs_done,
        clk_gacc,
        clk_opt
      };
    end
  endgenerate

  // POOLING LANES
  ldm_pool #(
      .ELEM_FMT(ELEM_FMT),
      .LANES   (LANES),
      .BUS_W   (BUS_W)
  ) u_pool (
      .clk            (clk_pool),
      .rst_n          (rst_n),
      .job_go         (job_go),
      .job_op         (job_op),
      .job_desc       (job_desc),
      .job_tdesc      (job_tdesc),
      .job_stop       (job_stop),
      .job_abort      (job_abort),
      .job_failed     (job_failed),
      .lk_valid       (lk_valid),
      .lk_ready       (lk_ready),
      .lk_weight      (lk_weight),
      .lk_count       (lk_count),
      .lk_first       (lk_first),
      .lk_last        (lk_last),
      .lk_empty       (lk_empty),
      .lk_end         (lk_end),
      .lk_bag         (lk_bag),
      .lk_pos         (lk_pos),
      .lk_addr        (lk_addr),
      .row_rsp_valid  (rd_rsp_valid[LDM_RC_ROW]),
      .row_rsp_ready  (rd_rsp_ready[LDM_RC_ROW]),
      .row_rsp_data   (rd_rsp_data[LDM_RC_ROW*BUS_W+:BUS_W]),
      .row_rsp_last   (rd_rsp_last[LDM_RC_ROW]),
      .row_rsp_err    (rd_rsp_err[LDM_RC_ROW]),
      .out_req_valid  (wr_req_valid[LDM_WC_POOL]),
      .out_req_ready  (wr_req_ready[LDM_WC_POOL]),
      .out_req_addr   (wr_req_addr[LDM_WC_POOL*32+:32]),
      .out_req_bytes  (wr_req_bytes[LDM_WC_POOL*9+:9]),
      .out_req_item   (wr_req_item[LDM_WC_POOL*24+:24]),
      .out_req_more   (wr_req_more[LDM_WC_POOL]),
      .out_req_barrier(wr_req_barrier[LDM_WC_POOL]),
      .out_dat_valid  (wr_dat_valid[LDM_WC_POOL]),
      .out_dat_ready  (wr_dat_ready[LDM_WC_POOL]),
      .out_dat_data   (wr_dat_data[LDM_WC_POOL*BUS_W+:BUS_W]),
      .out_dat_last   (wr_dat_last[LDM_WC_POOL]),
      .out_ack_valid  (wr_ack_valid[LDM_WC_POOL]),
      .out_ack_err    (wr_ack_err[LDM_WC_POOL]),
      .vec_valid      (vec_valid),
      .vec_ready      (vec_ready),
      .vec_data       (vec_data),
      .vec_last       (vec_last),
      .vec_bag        (vec_bag),
      .vec_dim        (vec_dim),
      .vec_cut        (vec_cut),
      .vec_busy       (vec_busy),
      .pool_done      (pool_done),
      .pool_fail      (pool_fail),
      .pool_code      (pool_code),
      .pool_item      (pool_item),
      .pool_addr      (pool_addr),
      .pool_count     (pool_count),
      .pool_busy      (pool_unit_busy),
      .pool_ram_sel   (pool_ram_sel)
  );

  // The stream port runs on the pooling clock, which stays on while the
  // port holds beats.
  assign pool_busy = pool_unit_busy | vec_busy;
  assign clk_vec   = clk_pool;

  // The gradient port runs on the accumulator's clock in the same way. The
  // flush drops beats without a clock, and the command processor keeps it
  // low in LQ.
  assign gacc_busy = gacc_unit_busy | gs_busy;
  assign clk_gs    = clk_gacc;
  assign gs_flush  = st_flush;

  // SELECTION UNITS
  generate
    if (SELECT_BUILT) begin : g_select
      // DELTA AND FEEDBACK UNIT
      ldm_dfb #(
          .ELEM_FMT (ELEM_FMT),
          .BUS_BYTES(BUS_BYTES)
      ) u_dfb (
          .clk              (clk_dfb),
          .rst_n            (rst_n),
          .job_go           (job_go),
          .job_op           (job_op),
          .job_desc         (job_desc),
          .job_tdesc        (job_tdesc),
          .job_abort        (job_abort),
          .job_stop         (job_stop),
          .cur_req_valid    (rd_req_valid[LDM_RC_CUR]),
          .cur_req_ready    (rd_req_ready[LDM_RC_CUR]),
          .cur_req_addr     (rd_req_addr[LDM_RC_CUR*32+:32]),
          .cur_req_bytes    (rd_req_bytes[LDM_RC_CUR*9+:9]),
          .cur_rsp_valid    (rd_rsp_valid[LDM_RC_CUR]),
          .cur_rsp_ready    (rd_rsp_ready[LDM_RC_CUR]),
          .cur_rsp_data     (rd_rsp_data[LDM_RC_CUR*BUS_W+:BUS_W]),
          .cur_rsp_last     (rd_rsp_last[LDM_RC_CUR]),
          .cur_rsp_err      (rd_rsp_err[LDM_RC_CUR]),
          .snap_req_valid   (rd_req_valid[LDM_RC_SNAP]),
          .snap_req_ready   (rd_req_ready[LDM_RC_SNAP]),
          .snap_req_addr    (rd_req_addr[LDM_RC_SNAP*32+:32]),
          .snap_req_bytes   (rd_req_bytes[LDM_RC_SNAP*9+:9]),
          .snap_rsp_valid   (rd_rsp_valid[LDM_RC_SNAP]),
          .snap_rsp_ready   (rd_rsp_ready[LDM_RC_SNAP]),
          .snap_rsp_data    (rd_rsp_data[LDM_RC_SNAP*BUS_W+:BUS_W]),
          .snap_rsp_last    (rd_rsp_last[LDM_RC_SNAP]),
          .snap_rsp_err     (rd_rsp_err[LDM_RC_SNAP]),
          .res_req_valid    (rd_req_valid[LDM_RC_RES]),
          .res_req_ready    (rd_req_ready[LDM_RC_RES]),
          .res_req_addr     (rd_req_addr[LDM_RC_RES*32+:32]),
          .res_req_bytes    (rd_req_bytes[LDM_RC_RES*9+:9]),
          .res_rsp_valid    (rd_rsp_valid[LDM_RC_RES]),
          .res_rsp_ready    (rd_rsp_ready[LDM_RC_RES]),
          .res_rsp_data     (rd_rsp_data[LDM_RC_RES*BUS_W+:BUS_W]),
          .res_rsp_last     (rd_rsp_last[LDM_RC_RES]),
          .res_rsp_err      (rd_rsp_err[LDM_RC_RES]),
          .rout_req_valid   (wr_req_valid[LDM_WC_RES]),
          .rout_req_ready   (wr_req_ready[LDM_WC_RES]),
          .rout_req_addr    (wr_req_addr[LDM_WC_RES*32+:32]),
          .rout_req_bytes   (wr_req_bytes[LDM_WC_RES*9+:9]),
          .rout_req_item    (wr_req_item[LDM_WC_RES*24+:24]),
          .rout_req_more    (wr_req_more[LDM_WC_RES]),
          .rout_req_barrier (wr_req_barrier[LDM_WC_RES]),
          .rout_dat_valid   (wr_dat_valid[LDM_WC_RES]),
          .rout_dat_ready   (wr_dat_ready[LDM_WC_RES]),
          .rout_dat_data    (wr_dat_data[LDM_WC_RES*BUS_W+:BUS_W]),
          .rout_dat_last    (wr_dat_last[LDM_WC_RES]),
          .rout_ack_valid   (wr_ack_valid[LDM_WC_RES]),
          .rout_ack_err     (wr_ack_err[LDM_WC_RES]),
          .kv_valid         (kv_valid),
          .kv_ready         (kv_ready),
          .kv_end           (kv_end),
          .kv_pass          (kv_pass),
          .kv_last          (kv_last),
          .kv_mask          (kv_mask),
          .kv_index         (kv_index),
          .kv_key           (kv_key),
          .kv_acc           (kv_acc),
          .tk_granted       (tk_granted),
          .tk_final_known   (tk_final_known),
          .tk_final         (tk_final),
          .ent_start        (ent_start),
          .ent_valid        (ent_valid),
          .ent_ready        (ent_ready),
          .ent_end          (ent_end),
          .ent_index        (ent_index),
          .ent_value        (ent_value),
          .mtab_req_valid   (wr_req_valid[LDM_WC_MTAB]),
          .mtab_req_ready   (wr_req_ready[LDM_WC_MTAB]),
          .mtab_req_addr    (wr_req_addr[LDM_WC_MTAB*32+:32]),
          .mtab_req_bytes   (wr_req_bytes[LDM_WC_MTAB*9+:9]),
          .mtab_req_item    (wr_req_item[LDM_WC_MTAB*24+:24]),
          .mtab_req_row_elem(wr_req_row_elem[LDM_WC_MTAB*8+:8]),
          .mtab_req_row_dim (wr_req_row_dim[LDM_WC_MTAB*8+:8]),
          .mtab_req_more    (wr_req_more[LDM_WC_MTAB]),
          .mtab_req_barrier (wr_req_barrier[LDM_WC_MTAB]),
          .mtab_dat_valid   (wr_dat_valid[LDM_WC_MTAB]),
          .mtab_dat_ready   (wr_dat_ready[LDM_WC_MTAB]),
          .mtab_dat_data    (wr_dat_data[LDM_WC_MTAB*BUS_W+:BUS_W]),
          .mtab_dat_last    (wr_dat_last[LDM_WC_MTAB]),
          .mtab_ack_valid   (wr_ack_valid[LDM_WC_MTAB]),
          .mtab_ack_err     (wr_ack_err[LDM_WC_MTAB]),
          .msnap_req_valid  (wr_req_valid[LDM_WC_MSNAP]),
          .msnap_req_ready  (wr_req_ready[LDM_WC_MSNAP]),
          .msnap_req_addr   (wr_req_addr[LDM_WC_MSNAP*32+:32]),
          .msnap_req_bytes  (wr_req_bytes[LDM_WC_MSNAP*9+:9]),
          .msnap_req_item   (wr_req_item[LDM_WC_MSNAP*24+:24]),
          .msnap_req_row_elem(wr_req_row_elem[LDM_WC_MSNAP*8+:8]),
          .msnap_req_row_dim(wr_req_row_dim[LDM_WC_MSNAP*8+:8]),
          .msnap_req_more   (wr_req_more[LDM_WC_MSNAP]),
          .msnap_req_barrier(wr_req_barrier[LDM_WC_MSNAP]),
          .msnap_dat_valid  (wr_dat_valid[LDM_WC_MSNAP]),
          .msnap_dat_ready  (wr_dat_ready[LDM_WC_MSNAP]),
          .msnap_dat_data   (wr_dat_data[LDM_WC_MSNAP*BUS_W+:BUS_W]),
          .msnap_dat_last   (wr_dat_last[LDM_WC_MSNAP]),
          .msnap_ack_valid  (wr_ack_valid[LDM_WC_MSNAP]),
          .msnap_ack_err    (wr_ack_err[LDM_WC_MSNAP]),
          .dfb_done         (dfb_done),
          .dfb_fail         (dfb_fail),
          .dfb_code         (dfb_code),
          .dfb_item         (dfb_item),
          .dfb_addr         (dfb_addr),
          .dfb_client       (dfb_client),
          .dfb_nan          (dfb_nan),
          .dfb_busy         (dfb_busy),
          .dfb_ram_sel      (dfb_ram_sel)
      );

      // DOWNLINK DECODER
      ldm_dnl #(
          .ELEM_FMT (ELEM_FMT),
          .BUS_BYTES(BUS_BYTES)
      ) u_dnl (
          .clk         (clk_dnl),
          .rst_n       (rst_n),
          .job_go      (job_go),
          .job_op      (job_op),
          .job_desc    (job_desc),
          .job_tdesc   (job_tdesc),
          .job_abort   (job_abort),
          .job_stop    (job_stop),
          .pk_req_valid(rd_req_valid[LDM_RC_DNL]),
          .pk_req_ready(rd_req_ready[LDM_RC_DNL]),
          .pk_req_addr (rd_req_addr[LDM_RC_DNL*32+:32]),
          .pk_req_bytes(rd_req_bytes[LDM_RC_DNL*9+:9]),
          .pk_rsp_valid(rd_rsp_valid[LDM_RC_DNL]),
          .pk_rsp_ready(rd_rsp_ready[LDM_RC_DNL]),
          .pk_rsp_data (rd_rsp_data[LDM_RC_DNL*BUS_W+:BUS_W]),
          .pk_rsp_last (rd_rsp_last[LDM_RC_DNL]),
          .pk_rsp_err  (rd_rsp_err[LDM_RC_DNL]),
          .ent_start   (ent_start),
          .ent_valid   (ent_valid),
          .ent_ready   (ent_ready),
          .ent_end     (ent_end),
          .ent_index   (ent_index),
          .ent_value   (ent_value),
          .dnl_done    (dnl_done),
          .dnl_fail    (dnl_fail),
          .dnl_code    (dnl_code),
          .dnl_item    (dnl_item),
          .dnl_addr    (dnl_addr),
          .dnl_client  (dnl_client),
          .dnl_reason  (dnl_reason),
          .dnl_count   (dnl_count),
          .dnl_busy    (dnl_busy)
      );

      // TOP-K SELECTOR
      ldm_topk #(
          .BUS_BYTES(BUS_BYTES)
      ) u_topk (
          .clk           (clk_topk),
          .rst_n         (rst_n),
          .job_go        (job_go),
          .job_op        (job_op),
          .job_desc      (job_desc),
          .job_tdesc     (job_tdesc),
          .job_abort     (job_abort),
          .job_stop      (job_stop),
          .kv_valid      (kv_valid),
          .kv_ready      (kv_ready),
          .kv_end        (kv_end),
          .kv_pass       (kv_pass),
          .kv_last       (kv_last),
          .kv_mask       (kv_mask),
          .kv_index      (kv_index),
          .kv_key        (kv_key),
          .kv_acc        (kv_acc),
          .tk_granted    (tk_granted),
          .tk_final_known(tk_final_known),
          .tk_final      (tk_final),
          .se_valid      (se_valid),
          .se_ready      (se_ready),
          .se_index      (se_index),
          .se_acc        (se_acc),
          .se_end        (se_end),
          .topk_done     (topk_done),
          .topk_fail     (topk_fail),
          .topk_code     (topk_code),
          .topk_item     (topk_item),
          .topk_passes   (topk_passes),
          .topk_busy     (topk_busy),
          .topk_ram_sel  (topk_ram_sel)
      );

      // QUANTIZER AND PACKETIZER
      ldm_pkt #(
          .ELEM_FMT (ELEM_FMT),
          .BUS_BYTES(BUS_BYTES)
      ) u_pkt (
          .clk              (clk_pkt),
          .rst_n            (rst_n),
          .job_go           (job_go),
          .job_op           (job_op),
          .job_desc         (job_desc),
          .job_tdesc        (job_tdesc),
          .job_abort        (job_abort),
          .job_stop         (job_stop),
          .se_valid         (se_valid),
          .se_ready         (se_ready),
          .se_index         (se_index),
          .se_acc           (se_acc),
          .se_end           (se_end),
          .pkt_req_valid    (wr_req_valid[LDM_WC_PKT]),
          .pkt_req_ready    (wr_req_ready[LDM_WC_PKT]),
          .pkt_req_addr     (wr_req_addr[LDM_WC_PKT*32+:32]),
          .pkt_req_bytes    (wr_req_bytes[LDM_WC_PKT*9+:9]),
          .pkt_req_item     (wr_req_item[LDM_WC_PKT*24+:24]),
          .pkt_req_more     (wr_req_more[LDM_WC_PKT]),
          .pkt_req_barrier  (wr_req_barrier[LDM_WC_PKT]),
          .pkt_req_word_item(wr_req_word_item[LDM_WC_PKT]),
          .pkt_dat_valid    (wr_dat_valid[LDM_WC_PKT]),
          .pkt_dat_ready    (wr_dat_ready[LDM_WC_PKT]),
          .pkt_dat_data     (wr_dat_data[LDM_WC_PKT*BUS_W+:BUS_W]),
          .pkt_dat_last     (wr_dat_last[LDM_WC_PKT]),
          .pkt_ack_valid    (wr_ack_valid[LDM_WC_PKT]),
          .pkt_ack_err      (wr_ack_err[LDM_WC_PKT]),
          .upq_grant_valid  (upq_grant_valid),
          .pkt_grant_ready  (pkt_grant_ready),
          .upq_grant_addr   (upq_grant_addr),
          .pkt_commit_valid (pkt_commit_valid),
          .upq_commit_ready (upq_commit_ready),
          .pkt_commit_end   (pkt_commit_end),
          .upq_full         (upq_full),
          .pkt_done         (pkt_done),
          .pkt_busy         (pkt_busy),
          .pkt_ram_sel      (pkt_ram_sel)
      );

      // UPLOAD QUEUE
      ldm_upq #(
          .BUS_W(BUS_W)
      ) u_upq (
          .clk             (clk_upq),
          .rst_n           (rst_n),
          .job_go          (job_go),
          .job_op          (job_op),
          .job_desc        (job_desc),
          .job_tdesc       (job_tdesc),
          .job_abort       (job_abort),
          .job_stop        (job_stop),
          .cfg_upq_base    (cfg_upq_base),
          .cfg_upq_slot    (cfg_upq_slot),
          .cfg_upq_log     (cfg_upq_log),
          .cfg_upq_cons    (cfg_upq_cons),
          .cfg_upq_paddr   (cfg_upq_paddr),
          .st_upq_prod     (st_upq_prod),
          .upq_grant_valid (upq_grant_valid),
          .pkt_grant_ready (pkt_grant_ready),
          .upq_grant_addr  (upq_grant_addr),
          .pkt_commit_valid(pkt_commit_valid),
          .upq_commit_ready(upq_commit_ready),
          .pkt_commit_end  (pkt_commit_end),
          .upq_full        (upq_full),
          .upq_req_valid   (wr_req_valid[LDM_WC_UPQ]),
          .upq_req_ready   (wr_req_ready[LDM_WC_UPQ]),
          .upq_req_addr    (wr_req_addr[LDM_WC_UPQ*32+:32]),
          .upq_req_bytes   (wr_req_bytes[LDM_WC_UPQ*9+:9]),
          .upq_req_item    (wr_req_item[LDM_WC_UPQ*24+:24]),
          .upq_req_more    (wr_req_more[LDM_WC_UPQ]),
          .upq_req_barrier (wr_req_barrier[LDM_WC_UPQ]),
          .upq_dat_valid   (wr_dat_valid[LDM_WC_UPQ]),
          .upq_dat_ready   (wr_dat_ready[LDM_WC_UPQ]),
          .upq_dat_data    (wr_dat_data[LDM_WC_UPQ*BUS_W+:BUS_W]),
          .upq_dat_last    (wr_dat_last[LDM_WC_UPQ]),
          .upq_ack_valid   (wr_ack_valid[LDM_WC_UPQ]),
          .upq_ack_err     (wr_ack_err[LDM_WC_UPQ]),
          .upq_done        (upq_done),
          .upq_count       (upq_count),
          .upq_busy        (upq_busy)
      );
    end else begin : g_no_select
      assign rd_req_valid[LDM_RC_DNL]               = 1'b0;
      assign rd_req_addr[LDM_RC_DNL*32+:32]         = 32'd0;
      assign rd_req_bytes[LDM_RC_DNL*9+:9]          = 9'd0;
      assign rd_rsp_ready[LDM_RC_DNL]               = 1'b0;
      assign wr_req_valid[LDM_WC_MTAB]              = 1'b0;
      assign wr_req_addr[LDM_WC_MTAB*32+:32]        = 32'd0;
      assign wr_req_bytes[LDM_WC_MTAB*9+:9]         = 9'd0;
      assign wr_req_item[LDM_WC_MTAB*24+:24]        = 24'd0;
      assign wr_req_row_elem[LDM_WC_MTAB*8+:8]      = 8'd0;
      assign wr_req_row_dim[LDM_WC_MTAB*8+:8]       = 8'd0;
      assign wr_req_more[LDM_WC_MTAB]               = 1'b0;
      assign wr_req_barrier[LDM_WC_MTAB]            = 1'b0;
      assign wr_dat_valid[LDM_WC_MTAB]              = 1'b0;
      assign wr_dat_data[LDM_WC_MTAB*BUS_W+:BUS_W]  = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_MTAB]               = 1'b0;
      assign wr_req_valid[LDM_WC_MSNAP]             = 1'b0;
      assign wr_req_addr[LDM_WC_MSNAP*32+:32]       = 32'd0;
      assign wr_req_bytes[LDM_WC_MSNAP*9+:9]        = 9'd0;
      assign wr_req_item[LDM_WC_MSNAP*24+:24]       = 24'd0;
      assign wr_req_row_elem[LDM_WC_MSNAP*8+:8]     = 8'd0;
      assign wr_req_row_dim[LDM_WC_MSNAP*8+:8]      = 8'd0;
      assign wr_req_more[LDM_WC_MSNAP]              = 1'b0;
      assign wr_req_barrier[LDM_WC_MSNAP]           = 1'b0;
      assign wr_dat_valid[LDM_WC_MSNAP]             = 1'b0;
      assign wr_dat_data[LDM_WC_MSNAP*BUS_W+:BUS_W] = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_MSNAP]              = 1'b0;
      assign ent_start                              = 1'b0;
      assign ent_valid                              = 1'b0;
      assign ent_ready                              = 1'b0;
      assign ent_end                                = 1'b0;
      assign ent_index                              = 21'd0;
      assign ent_value                              = 32'd0;
      assign dnl_done                               = 1'b0;
      assign dnl_fail                               = 1'b0;
      assign dnl_code                               = LDM_ST_OK;
      assign dnl_item                               = 24'd0;
      assign dnl_addr                               = 32'd0;
      assign dnl_client                             = 4'd0;
      assign dnl_reason                             = 8'd0;
      assign dnl_count                              = 21'd0;
      assign dnl_busy                               = 1'b0;
      assign rd_req_valid[LDM_RC_CUR]               = 1'b0;
      assign rd_req_addr[LDM_RC_CUR*32+:32]         = 32'd0;
      assign rd_req_bytes[LDM_RC_CUR*9+:9]          = 9'd0;
      assign rd_rsp_ready[LDM_RC_CUR]               = 1'b0;
      assign rd_req_valid[LDM_RC_SNAP]              = 1'b0;
      assign rd_req_addr[LDM_RC_SNAP*32+:32]        = 32'd0;
      assign rd_req_bytes[LDM_RC_SNAP*9+:9]         = 9'd0;
      assign rd_rsp_ready[LDM_RC_SNAP]              = 1'b0;
      assign rd_req_valid[LDM_RC_RES]               = 1'b0;
      assign rd_req_addr[LDM_RC_RES*32+:32]         = 32'd0;
      assign rd_req_bytes[LDM_RC_RES*9+:9]          = 9'd0;
      assign rd_rsp_ready[LDM_RC_RES]               = 1'b0;
      assign wr_req_valid[LDM_WC_RES]               = 1'b0;
      assign wr_req_addr[LDM_WC_RES*32+:32]         = 32'd0;
      assign wr_req_bytes[LDM_WC_RES*9+:9]          = 9'd0;
      assign wr_req_item[LDM_WC_RES*24+:24]         = 24'd0;
      assign wr_req_more[LDM_WC_RES]                = 1'b0;
      assign wr_req_barrier[LDM_WC_RES]             = 1'b0;
      assign wr_dat_valid[LDM_WC_RES]               = 1'b0;
      assign wr_dat_data[LDM_WC_RES*BUS_W+:BUS_W]   = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_RES]                = 1'b0;
      assign wr_req_valid[LDM_WC_PKT]               = 1'b0;
      assign wr_req_addr[LDM_WC_PKT*32+:32]         = 32'd0;
      assign wr_req_bytes[LDM_WC_PKT*9+:9]          = 9'd0;
      assign wr_req_item[LDM_WC_PKT*24+:24]         = 24'd0;
      assign wr_req_more[LDM_WC_PKT]                = 1'b0;
      assign wr_req_barrier[LDM_WC_PKT]             = 1'b0;
      assign wr_req_word_item[LDM_WC_PKT]           = 1'b0;
      assign wr_dat_valid[LDM_WC_PKT]               = 1'b0;
      assign wr_dat_data[LDM_WC_PKT*BUS_W+:BUS_W]   = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_PKT]                = 1'b0;
      assign wr_req_valid[LDM_WC_UPQ]               = 1'b0;
      assign wr_req_addr[LDM_WC_UPQ*32+:32]         = 32'd0;
      assign wr_req_bytes[LDM_WC_UPQ*9+:9]          = 9'd0;
      assign wr_req_item[LDM_WC_UPQ*24+:24]         = 24'd0;
      assign wr_req_more[LDM_WC_UPQ]                = 1'b0;
      assign wr_req_barrier[LDM_WC_UPQ]             = 1'b0;
      assign wr_dat_valid[LDM_WC_UPQ]               = 1'b0;
      assign wr_dat_data[LDM_WC_UPQ*BUS_W+:BUS_W]   = {BUS_W{1'b0}};
      assign wr_dat_last[LDM_WC_UPQ]                = 1'b0;
      assign kv_valid                               = 1'b0;
      assign kv_ready                               = 1'b0;
      assign kv_end                                 = 1'b0;
      assign kv_pass                                = 3'd0;
      assign kv_last                                = 1'b0;
      assign kv_mask                                = {KEY_LANES{1'b0}};
      assign kv_index                               = 21'd0;
      assign kv_key                                 = {(KEY_LANES * 32) {1'b0}};
      assign kv_acc                                 = {(KEY_LANES * 32) {1'b0}};
      assign tk_granted                             = 3'd0;
      assign tk_final_known                         = 1'b0;
      assign tk_final                               = 3'd0;
      assign se_valid                               = 1'b0;
      assign se_ready                               = 1'b0;
      assign se_index                               = 21'd0;
      assign se_acc                                 = 32'd0;
      assign se_end                                 = 1'b0;
      assign upq_grant_valid                        = 1'b0;
      assign pkt_grant_ready                        = 1'b0;
      assign upq_grant_addr                         = 32'd0;
      assign pkt_commit_valid                       = 1'b0;
      assign upq_commit_ready                       = 1'b0;
      assign pkt_commit_end                         = 1'b0;
      assign upq_full                               = 1'b0;
      assign st_upq_prod                            = 16'd0;
      assign dfb_done                               = 1'b0;
      assign dfb_fail                               = 1'b0;
      assign dfb_code                               = LDM_ST_OK;
      assign dfb_item                               = 24'd0;
      assign dfb_addr                               = 32'd0;
      assign dfb_client                             = 4'd0;
      assign dfb_nan                                = 21'd0;
      assign dfb_busy                               = 1'b0;
      assign dfb_ram_sel                            = 1'b0;
      assign topk_done                              = 1'b0;
      assign topk_fail                              = 1'b0;
      assign topk_code                              = LDM_ST_OK;
      assign topk_item                              = 24'd0;
      assign topk_passes                            = 3'd0;
      assign topk_busy                              = 1'b0;
      assign topk_ram_sel                           = 1'b0;
      assign pkt_done                               = 1'b0;
      assign pkt_busy                               = 1'b0;
      assign pkt_ram_sel                            = 1'b0;
      assign upq_done                               = 1'b0;
      assign upq_count                              = 16'd0;
      assign upq_busy                               = 1'b0;

      // The upload ring registers have no reader, because no SELECT_PACK starts.
      wire unused_upload = &{
        1'b0,
        cfg_upq_base,
        cfg_upq_log,
        cfg_upq_cons,
        cfg_upq_paddr,
        kv_valid,
        kv_ready,
        kv_end,
        kv_pass,
        kv_last,
        kv_mask,
        kv_index,
        kv_key,
        kv_acc,
        tk_granted,
        tk_final_known,
        tk_final,
        se_valid,
        se_ready,
        se_index,
        se_acc,
        se_end,
        upq_grant_valid,
        pkt_grant_ready,
        upq_grant_addr,
        pkt_commit_valid,
        upq_commit_ready,
        pkt_commit_end,
        upq_full,
        clk_dfb,
        clk_topk,
        clk_pkt,
        clk_upq,
        clk_dnl,
        ent_start,
        ent_valid,
        ent_ready,
        ent_end,
        ent_index,
        ent_value
      };
    end
  endgenerate

  // READ ENGINE
  ldm_gather #(
      .NRC        (NRC),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(BURST_BOUND),
      .NHAZ       (LDM_NHAZ)
  ) u_gather (
      .clk           (clk_gather),
      .rst_n         (rst_n),
      .rd_active     (job_rd_active),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req_addr   (rd_req_addr),
      .rd_req_bytes  (rd_req_bytes),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp_ready  (rd_rsp_ready),
      .rd_rsp_data   (rd_rsp_data),
      .rd_rsp_last   (rd_rsp_last),
      .rd_rsp_err    (rd_rsp_err),
      .haz_valid     (haz_valid),
      .haz_lo        (haz_lo),
      .haz_hi        (haz_hi),
      .haz_next      (haz_next),
      .haz_next_lo   (haz_next_lo),
      .haz_next_hi   (haz_next_hi),
      .mem_ar_valid  (mem_ar_valid),
      .mem_ar_ready  (mem_ar_ready),
      .mem_ar_id     (mem_ar_id),
      .mem_ar_addr   (mem_ar_addr),
      .mem_ar_len    (mem_ar_len),
      .mem_r_valid   (mem_r_valid),
      .mem_r_ready   (mem_r_ready),
      .mem_r_id      (mem_r_id),
      .mem_r_data    (mem_r_data),
      .mem_r_last    (mem_r_last),
      .mem_r_err     (mem_r_err),
      .gather_busy   (gather_busy),
      .gather_ram_sel(gather_ram_sel)
  );

  // WRITE ENGINE
  // Residual words carry one region index each, so their items step by word. The
  // packetizer marks its correction runs the same way and its packet chunks not.
  // Merged requests carry the row and element of their first byte, so that a
  // failing burst names the row that holds its own first byte.
  assign wr_req_word_item[LDM_WC_CMD]    = 1'b0;
  assign wr_req_word_item[LDM_WC_POOL]   = 1'b0;
  assign wr_req_word_item[LDM_WC_OROW]   = 1'b0;
  assign wr_req_word_item[LDM_WC_OSTATE] = 1'b0;
  assign wr_req_word_item[LDM_WC_RES]    = 1'b1;
  assign wr_req_word_item[LDM_WC_UPQ]    = 1'b0;
  assign wr_req_word_item[LDM_WC_MTAB]   = 1'b0;
  assign wr_req_word_item[LDM_WC_MSNAP]  = 1'b0;

  // Only the optimizer tells a dropped write-back from a failed one
  wire unused_ack_drop = &{1'b0, wr_ack_drop[NWC-1:LDM_WC_OSTATE+1], wr_ack_drop[LDM_WC_OROW-1:0]};

  genvar row_client;
  generate
    for (row_client = 0; row_client < NWC; row_client = row_client + 1) begin : g_row_item
      if (row_client != LDM_WC_MTAB && row_client != LDM_WC_MSNAP) begin : g_none
        assign wr_req_row_elem[row_client*8+:8] = 8'd0;
        assign wr_req_row_dim[row_client*8+:8]  = 8'd0;
      end
    end
  endgenerate

  ldm_wr #(
      .NWC        (NWC),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(BURST_BOUND),
      .NHAZ       (LDM_NHAZ),
      .BURST_BEATS(WR_BURST)
  ) u_wr (
      .clk             (clk_wr),
      .rst_n           (rst_n),
      .wr_stop         (job_stop),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req_addr     (wr_req_addr),
      .wr_req_bytes    (wr_req_bytes),
      .wr_req_item     (wr_req_item),
      .wr_req_word_item(wr_req_word_item),
      .wr_req_row_elem (wr_req_row_elem),
      .wr_req_row_dim  (wr_req_row_dim),
      .wr_req_more     (wr_req_more),
      .wr_req_barrier  (wr_req_barrier),
      .wr_dat_valid    (wr_dat_valid),
      .wr_dat_ready    (wr_dat_ready),
      .wr_dat_data     (wr_dat_data),
      .wr_dat_last     (wr_dat_last),
      .wr_ack_valid    (wr_ack_valid),
      .wr_ack_err      (wr_ack_err),
      .wr_ack_drop     (wr_ack_drop),
      .haz_valid       (haz_valid),
      .haz_lo          (haz_lo),
      .haz_hi          (haz_hi),
      .haz_next        (haz_next),
      .haz_next_lo     (haz_next_lo),
      .haz_next_hi     (haz_next_hi),
      .wr_err_clear    (wr_err_clear),
      .wr_err_valid    (wr_err_valid),
      .wr_err_tag      (wr_err_tag),
      .wr_err_addr     (wr_err_addr),
      .wr_err_count    (wr_err_count),
      .mem_aw_valid    (mem_aw_valid),
      .mem_aw_ready    (mem_aw_ready),
      .mem_aw_id       (mem_aw_id),
      .mem_aw_addr     (mem_aw_addr),
      .mem_aw_len      (mem_aw_len),
      .mem_w_valid     (mem_w_valid),
      .mem_w_ready     (mem_w_ready),
      .mem_w_data      (mem_w_data),
      .mem_w_strb      (mem_w_strb),
      .mem_w_last      (mem_w_last),
      .mem_b_valid     (mem_b_valid),
      .mem_b_ready     (mem_b_ready),
      .mem_b_id        (mem_b_id),
      .mem_b_err       (mem_b_err),
      .wr_busy         (wr_busy)
  );

endmodule
