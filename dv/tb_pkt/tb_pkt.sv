// Unit testbench top of the packetizer and the upload queue, driven from C++.
module tb_pkt #(
    parameter integer ELEM_FMT  = 0,
    parameter integer BUS_BYTES = 4
) (
    input clk,
    input rst_n,

    input         job_go,
    input [  3:0] job_op,
    input [511:0] job_desc,
    input [511:0] job_tdesc,
    input         job_abort,
    input         job_stop,

    input [31:0] cfg_upq_base,
    input [12:0] cfg_upq_slot,
    input [ 3:0] cfg_upq_log,
    input [15:0] cfg_upq_cons,
    input [31:0] cfg_upq_paddr,
    output [15:0] st_upq_prod,

    input         se_valid,
    output        se_ready,
    input  [20:0] se_index,
    input  [31:0] se_acc,
    input         se_end,

    output                   pkt_req_valid,
    input                    pkt_req_ready,
    output [           31:0] pkt_req_addr,
    output [            8:0] pkt_req_bytes,
    output [           23:0] pkt_req_item,
    output                   pkt_req_more,
    output                   pkt_req_barrier,
    output                   pkt_dat_valid,
    input                    pkt_dat_ready,
    output [BUS_BYTES*8-1:0] pkt_dat_data,
    output                   pkt_dat_last,
    input                    pkt_ack_valid,
    input                    pkt_ack_err,

    output                   upq_req_valid,
    input                    upq_req_ready,
    output [           31:0] upq_req_addr,
    output [            8:0] upq_req_bytes,
    output [           23:0] upq_req_item,
    output                   upq_req_more,
    output                   upq_req_barrier,
    output                   upq_dat_valid,
    input                    upq_dat_ready,
    output [BUS_BYTES*8-1:0] upq_dat_data,
    output                   upq_dat_last,
    input                    upq_ack_valid,
    input                    upq_ack_err,

    output        pkt_done,
    output        pkt_busy,
    output        upq_done,
    output [15:0] upq_count,
    output        upq_busy,
    output        upq_full,
    output reg [15:0] grant_drops,

    // CRC ALONE, 32-BIT AND 64-BIT WORDS
    input         crc_lq_start,
    input         crc_lq_valid,
    input  [31:0] crc_lq_data,
    input  [ 2:0] crc_lq_bytes,
    output [31:0] crc_lq_state,
    output [31:0] crc_lq_value,
    input         crc_lb_start,
    input         crc_lb_valid,
    input  [63:0] crc_lb_data,
    input  [ 3:0] crc_lb_bytes,
    output [31:0] crc_lb_state,
    output [31:0] crc_lb_value
);

  localparam integer BUS_W = BUS_BYTES * 8;

  wire        upq_grant_valid;
  wire        pkt_grant_ready;
  wire [31:0] upq_grant_addr;
  wire        pkt_commit_valid;
  wire        upq_commit_ready;
  wire        pkt_commit_end;
  wire        pkt_ram_sel;

  ldm_pkt #(
      .ELEM_FMT (ELEM_FMT),
      .BUS_BYTES(BUS_BYTES)
  ) u_pkt (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_go          (job_go),
      .job_op          (job_op),
      .job_desc        (job_desc),
      .job_tdesc       (job_tdesc),
      .job_abort       (job_abort),
      .job_stop        (job_stop),
      .se_valid        (se_valid),
      .se_ready        (se_ready),
      .se_index        (se_index),
      .se_acc          (se_acc),
      .se_end          (se_end),
      .pkt_req_valid   (pkt_req_valid),
      .pkt_req_ready   (pkt_req_ready),
      .pkt_req_addr    (pkt_req_addr),
      .pkt_req_bytes   (pkt_req_bytes),
      .pkt_req_item    (pkt_req_item),
      .pkt_req_more    (pkt_req_more),
      .pkt_req_barrier (pkt_req_barrier),
      .pkt_dat_valid   (pkt_dat_valid),
      .pkt_dat_ready   (pkt_dat_ready),
      .pkt_dat_data    (pkt_dat_data),
      .pkt_dat_last    (pkt_dat_last),
      .pkt_ack_valid   (pkt_ack_valid),
      .pkt_ack_err     (pkt_ack_err),
      .upq_grant_valid (upq_grant_valid),
      .pkt_grant_ready (pkt_grant_ready),
      .upq_grant_addr  (upq_grant_addr),
      .pkt_commit_valid(pkt_commit_valid),
      .upq_commit_ready(upq_commit_ready),
      .pkt_commit_end  (pkt_commit_end),
      .upq_full        (upq_full),
      .pkt_done        (pkt_done),
      .pkt_busy        (pkt_busy),
      .pkt_ram_sel     (pkt_ram_sel)
  );

  ldm_upq #(
      .BUS_W(BUS_W)
  ) u_upq (
      .clk             (clk),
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
      .upq_req_valid   (upq_req_valid),
      .upq_req_ready   (upq_req_ready),
      .upq_req_addr    (upq_req_addr),
      .upq_req_bytes   (upq_req_bytes),
      .upq_req_item    (upq_req_item),
      .upq_req_more    (upq_req_more),
      .upq_req_barrier (upq_req_barrier),
      .upq_dat_valid   (upq_dat_valid),
      .upq_dat_ready   (upq_dat_ready),
      .upq_dat_data    (upq_dat_data),
      .upq_dat_last    (upq_dat_last),
      .upq_ack_valid   (upq_ack_valid),
      .upq_ack_err     (upq_ack_err),
      .upq_done        (upq_done),
      .upq_count       (upq_count),
      .upq_busy        (upq_busy)
  );

  // CRC UNITS
  // Both bus widths sit in every build of the bench, beside the packetizer.
  ldm_crc32 #(
      .BUS_BYTES(4)
  ) u_crc_lq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (crc_lq_start),
      .word_valid(crc_lq_valid),
      .word_data (crc_lq_data),
      .word_bytes(crc_lq_bytes),
      .crc_state (crc_lq_state),
      .crc_value (crc_lq_value)
  );

  ldm_crc32 #(
      .BUS_BYTES(8)
  ) u_crc_lb (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (crc_lb_start),
      .word_valid(crc_lb_valid),
      .word_data (crc_lb_data),
      .word_bytes(crc_lb_bytes),
      .crc_state (crc_lb_state),
      .crc_value (crc_lb_value)
  );

  // CHANNEL RULES
  pkt_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_req_valid && !pkt_req_ready |=> pkt_req_valid && $stable(pkt_req_addr)
                                          && $stable(pkt_req_bytes) && $stable(pkt_req_item)
                                          && $stable(pkt_req_more) && $stable(pkt_req_barrier));

  pkt_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_dat_valid && !pkt_dat_ready |=> pkt_dat_valid && $stable(pkt_dat_data)
                                          && $stable(pkt_dat_last));

  upq_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      upq_req_valid && !upq_req_ready |=> upq_req_valid && $stable(upq_req_addr)
                                          && $stable(upq_req_bytes) && $stable(upq_req_item)
                                          && $stable(upq_req_barrier));

  upq_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      upq_dat_valid && !upq_dat_ready |=> upq_dat_valid && $stable(upq_dat_data)
                                          && $stable(upq_dat_last));

  // GRANT CHANNEL MONITOR
  // Counts grants withdrawn before they were taken. The slot offer is a
  // permission, so the upload queue may withdraw it once the job's last packet
  // has committed or the job stops, and only then. A test of its own checks
  // the count, so the other tests still report their own results.
  reg        grant_waiting;
  reg [31:0] grant_addr_held;
  reg        commit_end_seen;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_waiting   <= 1'b0;
      grant_addr_held <= 32'd0;
      grant_drops     <= 16'd0;
      commit_end_seen <= 1'b0;
    end else begin
      if (grant_waiting && !commit_end_seen && !job_abort && !job_stop &&
          (!upq_grant_valid || upq_grant_addr != grant_addr_held))
        grant_drops <= grant_drops + 16'd1;
      grant_waiting   <= upq_grant_valid && !pkt_grant_ready;
      grant_addr_held <= upq_grant_addr;
      if (job_go) commit_end_seen <= 1'b0;
      else if (pkt_commit_valid && upq_commit_ready && pkt_commit_end) commit_end_seen <= 1'b1;
    end
  end

  commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_commit_valid && !upq_commit_ready |=> pkt_commit_valid && $stable(pkt_commit_end));

  reports_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(pkt_done && $past(pkt_done))
                                                       && !(upq_done && $past(upq_done)));

endmodule
