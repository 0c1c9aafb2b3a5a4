// Index fetcher and deduplicator: bag lists, index checks, row requests and the slot pipeline head.
module ldm_idx #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    input wire         job_abort,
    input wire         job_stop,

    // BAG LIST READ CLIENT
    output wire             bag_req_valid,
    input  wire             bag_req_ready,
    output wire [     31:0] bag_req_addr,
    output wire [      8:0] bag_req_bytes,
    input  wire             bag_rsp_valid,
    output wire             bag_rsp_ready,
    input  wire [BUS_W-1:0] bag_rsp_data,
    input  wire             bag_rsp_last,
    input  wire             bag_rsp_err,

    // ROW READ CLIENT
    output wire        row_req_valid,
    input  wire        row_req_ready,
    output wire [31:0] row_req_addr,
    output wire [ 8:0] row_req_bytes,

    // LOOKUP STREAM TO POOLING
    output wire        lk_valid,
    input  wire        lk_ready,
    output wire [15:0] lk_weight,
    output wire [ 5:0] lk_count,
    output wire        lk_first,
    output wire        lk_last,
    output wire        lk_empty,
    output wire        lk_end,
    output wire [15:0] lk_bag,
    output wire [23:0] lk_pos,
    output wire [31:0] lk_addr,

    // GRADIENT REQUESTS
    output wire        gq_valid,
    input  wire        gq_ready,
    output wire [15:0] gq_bag,

    // GRADIENT ARRIVALS
    input wire gr_valid,
    input wire gr_err,

    // SLOT OPERATIONS
    output wire        so_valid,
    input  wire        so_ready,
    output wire        so_kind,
    output wire [ 7:0] so_slot,
    output wire [15:0] so_row,
    output wire        so_first,
    output wire        so_flush,
    output wire [15:0] so_weight,
    output wire [ 5:0] so_count,
    output wire [15:0] so_bag,
    output wire [ 4:0] so_pos,
    output wire        so_last,
    output wire        so_end,

    // SLOT FREES
    input wire       sf_valid,
    input wire [7:0] sf_slot,
    input wire       sf_ok,

    // SLOT BUFFER STATUS
    output wire [15:0] dd_count,
    output wire [ 4:0] dd_lookup,
    output wire        dd_slots_busy,
    output wire [ 2:0] dd_table,
    output wire        dd_table_valid,

    // FETCH REPORT
    output wire        idx_done,
    output wire        idx_fail,
    output wire [ 7:0] idx_code,
    output wire [23:0] idx_item,
    output wire [31:0] idx_addr,

    // DEDUPLICATOR REPORT
    output wire        dd_done,
    output wire        dd_fail,
    output wire [ 7:0] dd_code,
    output wire [23:0] dd_item,

    // POWER
    output wire idx_busy,
    output wire idx_ram_sel
);

  `include "ldm_defs.vh"

  // LOOKUP ROUTING
  // GATHER sends the lookup stream to pooling and BACKWARD to the deduplicator.
  // The fetch queue is cleared at job_go, so the route changes while it is empty.
  reg         to_dedup;

  wire        fetch_lk_valid;
  wire        fetch_lk_ready;
  wire        dedup_lk_ready;
  wire [15:0] fetch_lk_row;
  wire        fetch_busy;
  wire        dedup_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      to_dedup <= 1'b0;
    end else if (job_go && (job_op == LDM_OP_GATHER)) begin
      to_dedup <= 1'b0;
    end else if (job_go && (job_op == LDM_OP_BACKWARD)) begin
      to_dedup <= 1'b1;
    end
  end

  assign lk_valid       = fetch_lk_valid && !to_dedup;
  assign fetch_lk_ready = to_dedup ? dedup_lk_ready : lk_ready;

  // BAG-LIST FETCH
  ldm_idx_fetch #(
      .BUS_W(BUS_W)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_go       (job_go),
      .job_op       (job_op),
      .job_desc     (job_desc),
      .job_tdesc    (job_tdesc),
      .job_abort    (job_abort),
      .job_stop     (job_stop),
      .bag_req_valid(bag_req_valid),
      .bag_req_ready(bag_req_ready),
      .bag_req_addr (bag_req_addr),
      .bag_req_bytes(bag_req_bytes),
      .bag_rsp_valid(bag_rsp_valid),
      .bag_rsp_ready(bag_rsp_ready),
      .bag_rsp_data (bag_rsp_data),
      .bag_rsp_last (bag_rsp_last),
      .bag_rsp_err  (bag_rsp_err),
      .row_req_valid(row_req_valid),
      .row_req_ready(row_req_ready),
      .row_req_addr (row_req_addr),
      .row_req_bytes(row_req_bytes),
      .lk_valid     (fetch_lk_valid),
      .lk_ready     (fetch_lk_ready),
      .lk_weight    (lk_weight),
      .lk_count     (lk_count),
      .lk_first     (lk_first),
      .lk_last      (lk_last),
      .lk_empty     (lk_empty),
      .lk_end       (lk_end),
      .lk_bag       (lk_bag),
      .lk_pos       (lk_pos),
      .lk_addr      (lk_addr),
      .lk_row       (fetch_lk_row),
      .idx_done     (idx_done),
      .idx_fail     (idx_fail),
      .idx_code     (idx_code),
      .idx_item     (idx_item),
      .idx_addr     (idx_addr),
      .idx_busy     (fetch_busy)
  );

  // DEDUPLICATOR
  ldm_idx_dedup u_dedup (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_go        (job_go),
      .job_op        (job_op),
      .job_desc      (job_desc),
      .job_tdesc     (job_tdesc),
      .job_abort     (job_abort),
      .job_stop      (job_stop),
      .lk_valid      (fetch_lk_valid && to_dedup),
      .lk_ready      (dedup_lk_ready),
      .lk_weight     (lk_weight),
      .lk_count      (lk_count),
      .lk_first      (lk_first),
      .lk_last       (lk_last),
      .lk_empty      (lk_empty),
      .lk_end        (lk_end),
      .lk_bag        (lk_bag),
      .lk_pos        (lk_pos),
      .lk_addr       (lk_addr),
      .lk_row        (fetch_lk_row),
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
      .dd_done       (dd_done),
      .dd_fail       (dd_fail),
      .dd_code       (dd_code),
      .dd_item       (dd_item),
      .dd_busy       (dedup_busy),
      .dd_ram_sel    (idx_ram_sel)
  );

  assign idx_busy = fetch_busy || dedup_busy;

endmodule
