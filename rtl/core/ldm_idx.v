// Index fetcher: bag-list streaming, index checks and row requests.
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

    // LOOKUP STREAM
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

    // REPORT
    output wire        idx_done,
    output wire        idx_fail,
    output wire [ 7:0] idx_code,
    output wire [23:0] idx_item,
    output wire [31:0] idx_addr,
    output wire        idx_busy,
    output wire        idx_ram_sel
);

  // The fetch part keeps its queues in flops.
  assign idx_ram_sel = 1'b0;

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
      .lk_valid     (lk_valid),
      .lk_ready     (lk_ready),
      .lk_weight    (lk_weight),
      .lk_count     (lk_count),
      .lk_first     (lk_first),
      .lk_last      (lk_last),
      .lk_empty     (lk_empty),
      .lk_end       (lk_end),
      .lk_bag       (lk_bag),
      .lk_pos       (lk_pos),
      .lk_addr      (lk_addr),
      .idx_done     (idx_done),
      .idx_fail     (idx_fail),
      .idx_code     (idx_code),
      .idx_item     (idx_item),
      .idx_addr     (idx_addr),
      .idx_busy     (idx_busy)
  );

endmodule
