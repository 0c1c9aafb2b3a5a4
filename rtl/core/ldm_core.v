// Build-independent engine core: every unit between the register port and the memory port.
module ldm_core #(
    parameter integer ELEM_FMT    = 0,     // 0 int16 (LQ), 1 bfloat16 (LB)
    parameter integer LANES       = 2,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024,
    parameter integer BUS_W       = BUS_BYTES * 8
) (
    input  wire                 clk,
    input  wire                 rst_n,

    // REGISTER PORT
    input  wire                 rg_sel,
    input  wire                 rg_valid,
    input  wire                 rg_write,
    input  wire [11:0]          rg_addr,
    input  wire [31:0]          rg_wdata,
    input  wire [3:0]           rg_wstrb,
    output wire                 rg_done,
    output wire [31:0]          rg_rdata,
    output wire                 rg_err,

    // MEMORY PORT, READ
    output wire                 mem_ar_valid,
    input  wire                 mem_ar_ready,
    output wire [2:0]           mem_ar_id,
    output wire [31:0]          mem_ar_addr,
    output wire [3:0]           mem_ar_len,
    input  wire                 mem_r_valid,
    output wire                 mem_r_ready,
    input  wire [2:0]           mem_r_id,
    input  wire [BUS_W-1:0]     mem_r_data,
    input  wire                 mem_r_last,
    input  wire                 mem_r_err,

    // MEMORY PORT, WRITE
    output wire                 mem_aw_valid,
    input  wire                 mem_aw_ready,
    output wire [2:0]           mem_aw_id,
    output wire [31:0]          mem_aw_addr,
    output wire [3:0]           mem_aw_len,
    output wire                 mem_w_valid,
    input  wire                 mem_w_ready,
    output wire [BUS_W-1:0]     mem_w_data,
    output wire [BUS_BYTES-1:0] mem_w_strb,
    output wire                 mem_w_last,
    input  wire                 mem_b_valid,
    output wire                 mem_b_ready,
    input  wire [2:0]           mem_b_id,
    input  wire                 mem_b_err,

    // BUS ADAPTER CLOCK
    input  wire                 bus_busy,
    output wire                 clk_bus,

    // INTERRUPTS
    output wire                 irq_done,
    output wire                 irq_error,

    // Q-CHANNEL
    input  wire                 qreq_n,
    output wire                 qaccept_n,
    output wire                 qdeny,
    output wire                 qactive
);

`include "ldm_defs.vh"

  localparam integer NRC = LDM_NRC;
  localparam integer NWC = LDM_NWC;
  localparam integer NGATE = 7;

  // GATED CLOCKS
  wire clk_regs;
  wire clk_cmd;
  wire clk_idx;
  wire clk_pool;
  wire clk_gather;
  wire clk_wr;

  // CONFIGURATION FROM REGISTERS
  wire        cfg_enable;
  wire [31:0] cfg_cmd_base;
  wire [3:0]  cfg_cmd_log;
  wire [15:0] cfg_cmd_prod;
  wire [31:0] cfg_tdesc_base;
  wire        cfg_abort;
  wire        cfg_resume;
  wire        cfg_doorbell;

  // STATUS TO REGISTERS
  wire        st_busy;
  wire        st_halted;
  wire        st_fence;
  wire [3:0]  st_op;
  wire [15:0] st_cmd_cons;
  wire        st_pending;
  wire [7:0]  st_err_code;
  wire [31:0] st_err_tag;
  wire [31:0] st_err_addr;
  wire [15:0] st_err_count;
  wire        irq_set_done;
  wire        irq_set_error;
  wire        irq_pending;

  // JOB CONTEXT
  wire         job_go;
  wire [3:0]   job_op;
  wire [511:0] job_desc;
  wire [511:0] job_tdesc;
  wire         job_abort;
  wire         job_stop;
  wire [NRC-1:0] job_rd_active;

  // UNIT REPORTS
  wire        idx_done;
  wire        idx_fail;
  wire [7:0]  idx_code;
  wire [23:0] idx_item;
  wire [31:0] idx_addr;
  wire        pool_done;
  wire        pool_fail;
  wire [7:0]  pool_code;
  wire [23:0] pool_item;
  wire [31:0] pool_addr;
  wire [15:0] pool_count;

  // WRITE ENGINE ERROR CAPTURE
  wire        wr_err_clear;
  wire        wr_err_valid;
  wire [27:0] wr_err_tag;
  wire [31:0] wr_err_addr;
  wire [15:0] wr_err_count;

  // READ CLIENTS
  wire [NRC-1:0]       rd_req_valid;
  wire [NRC-1:0]       rd_req_ready;
  wire [NRC*32-1:0]    rd_req_addr;
  wire [NRC*9-1:0]     rd_req_bytes;
  wire [NRC-1:0]       rd_rsp_valid;
  wire [NRC-1:0]       rd_rsp_ready;
  wire [NRC*BUS_W-1:0] rd_rsp_data;
  wire [NRC-1:0]       rd_rsp_last;
  wire [NRC-1:0]       rd_rsp_err;

  // WRITE CLIENTS
  wire [NWC-1:0]       wr_req_valid;
  wire [NWC-1:0]       wr_req_ready;
  wire [NWC*32-1:0]    wr_req_addr;
  wire [NWC*9-1:0]     wr_req_bytes;
  wire [NWC*24-1:0]    wr_req_item;
  wire [NWC-1:0]       wr_req_more;
  wire [NWC-1:0]       wr_req_barrier;
  wire [NWC-1:0]       wr_dat_valid;
  wire [NWC-1:0]       wr_dat_ready;
  wire [NWC*BUS_W-1:0] wr_dat_data;
  wire [NWC-1:0]       wr_dat_last;
  wire [NWC-1:0]       wr_ack_valid;
  wire [NWC-1:0]       wr_ack_err;

  // HAZARD TABLE
  wire [LDM_NHAZ-1:0]    haz_valid;
  wire [LDM_NHAZ*32-1:0] haz_lo;
  wire [LDM_NHAZ*32-1:0] haz_hi;

  // LOOKUP STREAM, INDEX FETCH TO POOLING
  wire        lk_valid;
  wire        lk_ready;
  wire [15:0] lk_weight;
  wire [5:0]  lk_count;
  wire        lk_first;
  wire        lk_last;
  wire        lk_empty;
  wire        lk_end;
  wire [15:0] lk_bag;
  wire [23:0] lk_pos;
  wire [31:0] lk_addr;

  // BUSY AND IDLE
  wire cmd_busy;
  wire idx_busy;
  wire pool_busy;
  wire gather_busy;
  wire wr_busy;
  wire regs_busy;
  wire idx_ram_sel;
  wire pool_ram_sel;
  wire gather_ram_sel;
  wire q_stopped;

  // TEST OBSERVATION
  wire [NGATE-1:0] core_gate_en;
  wire             core_sram_sel_any;

  assign core_sram_sel_any = idx_ram_sel | pool_ram_sel | gather_ram_sel;

  // UNUSED CLIENTS OF THIS BUILD'S JOBS
  // The training and upload units attach here; until then their client ports are idle.
  assign rd_req_valid[NRC-1:LDM_RC_GRAD]                   = {(NRC - LDM_RC_GRAD){1'b0}};
  assign rd_req_addr[NRC*32-1:LDM_RC_GRAD*32]              = {(NRC - LDM_RC_GRAD) * 32{1'b0}};
  assign rd_req_bytes[NRC*9-1:LDM_RC_GRAD*9]               = {(NRC - LDM_RC_GRAD) * 9{1'b0}};
  assign rd_rsp_ready[NRC-1:LDM_RC_GRAD]                   = {(NRC - LDM_RC_GRAD){1'b1}};
  assign wr_req_valid[NWC-1:LDM_WC_OROW]                   = {(NWC - LDM_WC_OROW){1'b0}};
  assign wr_req_addr[NWC*32-1:LDM_WC_OROW*32]              = {(NWC - LDM_WC_OROW) * 32{1'b0}};
  assign wr_req_bytes[NWC*9-1:LDM_WC_OROW*9]               = {(NWC - LDM_WC_OROW) * 9{1'b0}};
  assign wr_req_item[NWC*24-1:LDM_WC_OROW*24]              = {(NWC - LDM_WC_OROW) * 24{1'b0}};
  assign wr_req_more[NWC-1:LDM_WC_OROW]                    = {(NWC - LDM_WC_OROW){1'b0}};
  assign wr_req_barrier[NWC-1:LDM_WC_OROW]                 = {(NWC - LDM_WC_OROW){1'b0}};
  assign wr_dat_valid[NWC-1:LDM_WC_OROW]                   = {(NWC - LDM_WC_OROW){1'b0}};
  assign wr_dat_data[NWC*BUS_W-1:LDM_WC_OROW*BUS_W]        = {(NWC - LDM_WC_OROW) * BUS_W{1'b0}};
  assign wr_dat_last[NWC-1:LDM_WC_OROW]                    = {(NWC - LDM_WC_OROW){1'b0}};

  // POWER CONTROLLER
  ldm_pwr #(
      .NGATE(NGATE)
  ) u_pwr (
      .clk          (clk),
      .rst_n        (rst_n),
      .rg_sel       (rg_sel),
      .regs_busy    (regs_busy),
      .cmd_busy     (cmd_busy),
      .cmd_wake     (cfg_doorbell | cfg_abort | cfg_resume | st_pending),
      .job_active   (st_busy),
      .idx_busy     (idx_busy),
      .pool_busy    (pool_busy),
      .gather_busy  (gather_busy),
      .wr_busy      (wr_busy),
      .bus_busy     (bus_busy),
      .st_halted    (st_halted),
      .st_pending   (st_pending),
      .irq_pending  (irq_pending),
      .slots_busy   (1'b0),
      .qreq_n       (qreq_n),
      .qaccept_n    (qaccept_n),
      .qdeny        (qdeny),
      .qactive      (qactive),
      .q_stopped    (q_stopped),
      .clk_regs     (clk_regs),
      .clk_cmd      (clk_cmd),
      .clk_idx      (clk_idx),
      .clk_pool     (clk_pool),
      .clk_gather   (clk_gather),
      .clk_wr       (clk_wr),
      .clk_bus      (clk_bus),
      .gate_en      (core_gate_en)
  );

  // REGISTER BLOCK
  ldm_regs #(
      .ELEM_FMT (ELEM_FMT),
      .LANES    (LANES),
      .BUS_BYTES(BUS_BYTES)
  ) u_regs (
      .clk            (clk_regs),
      .rst_n          (rst_n),
      .rg_valid       (rg_valid),
      .rg_write       (rg_write),
      .rg_addr        (rg_addr),
      .rg_wdata       (rg_wdata),
      .rg_wstrb       (rg_wstrb),
      .rg_done        (rg_done),
      .rg_rdata       (rg_rdata),
      .rg_err         (rg_err),
      .cfg_enable     (cfg_enable),
      .cfg_cmd_base   (cfg_cmd_base),
      .cfg_cmd_log    (cfg_cmd_log),
      .cfg_cmd_prod   (cfg_cmd_prod),
      .cfg_tdesc_base (cfg_tdesc_base),
      .cfg_abort      (cfg_abort),
      .cfg_resume     (cfg_resume),
      .cfg_doorbell   (cfg_doorbell),
      .st_busy        (st_busy),
      .st_halted      (st_halted),
      .st_qstop       (q_stopped),
      .st_fence       (st_fence),
      .st_slots       (1'b0),
      .st_op          (st_op),
      .st_cmd_cons    (st_cmd_cons),
      .st_err_code    (st_err_code),
      .st_err_tag     (st_err_tag),
      .st_err_addr    (st_err_addr),
      .st_err_count   (st_err_count),
      .irq_set_done   (irq_set_done),
      .irq_set_error  (irq_set_error),
      .irq_done       (irq_done),
      .irq_error      (irq_error),
      .irq_pending    (irq_pending),
      .regs_busy      (regs_busy)
  );

  // COMMAND PROCESSOR
  ldm_cmd #(
      .BUS_W(BUS_W),
      .NRC  (NRC)
  ) u_cmd (
      .clk            (clk_cmd),
      .rst_n          (rst_n),
      .cfg_enable     (cfg_enable),
      .cfg_cmd_base   (cfg_cmd_base),
      .cfg_cmd_log    (cfg_cmd_log),
      .cfg_cmd_prod   (cfg_cmd_prod),
      .cfg_tdesc_base (cfg_tdesc_base),
      .cfg_abort      (cfg_abort),
      .cfg_resume     (cfg_resume),
      .q_stopped      (q_stopped),
      .st_busy        (st_busy),
      .st_halted      (st_halted),
      .st_fence       (st_fence),
      .st_op          (st_op),
      .st_cmd_cons    (st_cmd_cons),
      .st_pending     (st_pending),
      .st_err_code    (st_err_code),
      .st_err_tag     (st_err_tag),
      .st_err_addr    (st_err_addr),
      .st_err_count   (st_err_count),
      .irq_set_done   (irq_set_done),
      .irq_set_error  (irq_set_error),
      .rc_req_valid   (rd_req_valid[LDM_RC_CMD]),
      .rc_req_ready   (rd_req_ready[LDM_RC_CMD]),
      .rc_req_addr    (rd_req_addr[LDM_RC_CMD*32+:32]),
      .rc_req_bytes   (rd_req_bytes[LDM_RC_CMD*9+:9]),
      .rc_rsp_valid   (rd_rsp_valid[LDM_RC_CMD]),
      .rc_rsp_ready   (rd_rsp_ready[LDM_RC_CMD]),
      .rc_rsp_data    (rd_rsp_data[LDM_RC_CMD*BUS_W+:BUS_W]),
      .rc_rsp_last    (rd_rsp_last[LDM_RC_CMD]),
      .rc_rsp_err     (rd_rsp_err[LDM_RC_CMD]),
      .wc_req_valid   (wr_req_valid[LDM_WC_CMD]),
      .wc_req_ready   (wr_req_ready[LDM_WC_CMD]),
      .wc_req_addr    (wr_req_addr[LDM_WC_CMD*32+:32]),
      .wc_req_bytes   (wr_req_bytes[LDM_WC_CMD*9+:9]),
      .wc_req_item    (wr_req_item[LDM_WC_CMD*24+:24]),
      .wc_req_more    (wr_req_more[LDM_WC_CMD]),
      .wc_req_barrier (wr_req_barrier[LDM_WC_CMD]),
      .wc_dat_valid   (wr_dat_valid[LDM_WC_CMD]),
      .wc_dat_ready   (wr_dat_ready[LDM_WC_CMD]),
      .wc_dat_data    (wr_dat_data[LDM_WC_CMD*BUS_W+:BUS_W]),
      .wc_dat_last    (wr_dat_last[LDM_WC_CMD]),
      .wc_ack_valid   (wr_ack_valid[LDM_WC_CMD]),
      .wc_ack_err     (wr_ack_err[LDM_WC_CMD]),
      .job_go         (job_go),
      .job_op         (job_op),
      .job_desc       (job_desc),
      .job_tdesc      (job_tdesc),
      .job_abort      (job_abort),
      .job_stop       (job_stop),
      .job_rd_active  (job_rd_active),
      .idx_done       (idx_done),
      .idx_fail       (idx_fail),
      .idx_code       (idx_code),
      .idx_item       (idx_item),
      .idx_addr       (idx_addr),
      .pool_done      (pool_done),
      .pool_fail      (pool_fail),
      .pool_code      (pool_code),
      .pool_item      (pool_item),
      .pool_addr      (pool_addr),
      .pool_count     (pool_count),
      .wr_err_clear   (wr_err_clear),
      .wr_err_valid   (wr_err_valid),
      .wr_err_tag     (wr_err_tag),
      .wr_err_addr    (wr_err_addr),
      .wr_err_count   (wr_err_count),
      .gather_busy    (gather_busy),
      .wr_busy        (wr_busy),
      .cmd_busy       (cmd_busy)
  );

  // INDEX FETCHER
  ldm_idx #(
      .BUS_W(BUS_W)
  ) u_idx (
      .clk            (clk_idx),
      .rst_n          (rst_n),
      .job_go         (job_go),
      .job_op         (job_op),
      .job_desc       (job_desc),
      .job_tdesc      (job_tdesc),
      .job_abort      (job_abort),
      .job_stop       (job_stop),
      .bag_req_valid  (rd_req_valid[LDM_RC_BAG]),
      .bag_req_ready  (rd_req_ready[LDM_RC_BAG]),
      .bag_req_addr   (rd_req_addr[LDM_RC_BAG*32+:32]),
      .bag_req_bytes  (rd_req_bytes[LDM_RC_BAG*9+:9]),
      .bag_rsp_valid  (rd_rsp_valid[LDM_RC_BAG]),
      .bag_rsp_ready  (rd_rsp_ready[LDM_RC_BAG]),
      .bag_rsp_data   (rd_rsp_data[LDM_RC_BAG*BUS_W+:BUS_W]),
      .bag_rsp_last   (rd_rsp_last[LDM_RC_BAG]),
      .bag_rsp_err    (rd_rsp_err[LDM_RC_BAG]),
      .row_req_valid  (rd_req_valid[LDM_RC_ROW]),
      .row_req_ready  (rd_req_ready[LDM_RC_ROW]),
      .row_req_addr   (rd_req_addr[LDM_RC_ROW*32+:32]),
      .row_req_bytes  (rd_req_bytes[LDM_RC_ROW*9+:9]),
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
      .idx_done       (idx_done),
      .idx_fail       (idx_fail),
      .idx_code       (idx_code),
      .idx_item       (idx_item),
      .idx_addr       (idx_addr),
      .idx_busy       (idx_busy),
      .idx_ram_sel    (idx_ram_sel)
  );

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
      .pool_done      (pool_done),
      .pool_fail      (pool_fail),
      .pool_code      (pool_code),
      .pool_item      (pool_item),
      .pool_addr      (pool_addr),
      .pool_count     (pool_count),
      .pool_busy      (pool_busy),
      .pool_ram_sel   (pool_ram_sel)
  );

  // READ ENGINE
  ldm_gather #(
      .NRC        (NRC),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(BURST_BOUND),
      .NHAZ       (LDM_NHAZ)
  ) u_gather (
      .clk          (clk_gather),
      .rst_n        (rst_n),
      .rd_active    (job_rd_active),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req_addr  (rd_req_addr),
      .rd_req_bytes (rd_req_bytes),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp_data  (rd_rsp_data),
      .rd_rsp_last  (rd_rsp_last),
      .rd_rsp_err   (rd_rsp_err),
      .haz_valid    (haz_valid),
      .haz_lo       (haz_lo),
      .haz_hi       (haz_hi),
      .mem_ar_valid (mem_ar_valid),
      .mem_ar_ready (mem_ar_ready),
      .mem_ar_id    (mem_ar_id),
      .mem_ar_addr  (mem_ar_addr),
      .mem_ar_len   (mem_ar_len),
      .mem_r_valid  (mem_r_valid),
      .mem_r_ready  (mem_r_ready),
      .mem_r_id     (mem_r_id),
      .mem_r_data   (mem_r_data),
      .mem_r_last   (mem_r_last),
      .mem_r_err    (mem_r_err),
      .gather_busy  (gather_busy),
      .gather_ram_sel(gather_ram_sel)
  );

  // WRITE ENGINE
  ldm_wr #(
      .NWC        (NWC),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(BURST_BOUND),
      .NHAZ       (LDM_NHAZ)
  ) u_wr (
      .clk            (clk_wr),
      .rst_n          (rst_n),
      .wr_stop        (job_stop),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req_addr    (wr_req_addr),
      .wr_req_bytes   (wr_req_bytes),
      .wr_req_item    (wr_req_item),
      .wr_req_more    (wr_req_more),
      .wr_req_barrier (wr_req_barrier),
      .wr_dat_valid   (wr_dat_valid),
      .wr_dat_ready   (wr_dat_ready),
      .wr_dat_data    (wr_dat_data),
      .wr_dat_last    (wr_dat_last),
      .wr_ack_valid   (wr_ack_valid),
      .wr_ack_err     (wr_ack_err),
      .haz_valid      (haz_valid),
      .haz_lo         (haz_lo),
      .haz_hi         (haz_hi),
      .wr_err_clear   (wr_err_clear),
      .wr_err_valid   (wr_err_valid),
      .wr_err_tag     (wr_err_tag),
      .wr_err_addr    (wr_err_addr),
      .wr_err_count   (wr_err_count),
      .mem_aw_valid   (mem_aw_valid),
      .mem_aw_ready   (mem_aw_ready),
      .mem_aw_id      (mem_aw_id),
      .mem_aw_addr    (mem_aw_addr),
      .mem_aw_len     (mem_aw_len),
      .mem_w_valid    (mem_w_valid),
      .mem_w_ready    (mem_w_ready),
      .mem_w_data     (mem_w_data),
      .mem_w_strb     (mem_w_strb),
      .mem_w_last     (mem_w_last),
      .mem_b_valid    (mem_b_valid),
      .mem_b_ready    (mem_b_ready),
      .mem_b_id       (mem_b_id),
      .mem_b_err      (mem_b_err),
      .wr_busy        (wr_busy)
  );

endmodule
