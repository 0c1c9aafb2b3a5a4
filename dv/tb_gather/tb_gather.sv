// Unit testbench top of the read engine, driven from C++.
module tb_gather #(
    parameter integer NRC         = 9,
    parameter integer NHAZ        = 8,
    parameter integer BUS_BYTES   = 4,
    parameter integer BURST_BOUND = 1024
) (
    input                                 clk,
    input                                 rst_n,
    input  [                   NRC-1:0]   rd_active,
    input  [                   NRC-1:0]   rd_req_valid,
    output [                   NRC-1:0]   rd_req_ready,
    input  [                NRC*32-1:0]   rd_req_addr,
    input  [                 NRC*9-1:0]   rd_req_bytes,
    output [                   NRC-1:0]   rd_rsp_valid,
    input  [                   NRC-1:0]   rd_rsp_ready,
    output [      NRC*BUS_BYTES*8-1:0]    rd_rsp_data,
    output [                   NRC-1:0]   rd_rsp_last,
    output [                   NRC-1:0]   rd_rsp_err,
    input  [                  NHAZ-1:0]   haz_valid,
    input  [               NHAZ*32-1:0]   haz_lo,
    input  [               NHAZ*32-1:0]   haz_hi,
    input  [                  NHAZ-1:0]   haz_next,
    input  [                      31:0]   haz_next_lo,
    input  [                      31:0]   haz_next_hi,
    output                                mem_ar_valid,
    input                                 mem_ar_ready,
    output [                       2:0]   mem_ar_id,
    output [                      31:0]   mem_ar_addr,
    output [                       3:0]   mem_ar_len,
    input                                 mem_r_valid,
    output                                mem_r_ready,
    input  [                       2:0]   mem_r_id,
    input  [           BUS_BYTES*8-1:0]   mem_r_data,
    input                                 mem_r_last,
    input                                 mem_r_err,
    output                                gather_busy,
    output                                gather_ram_sel
);

  localparam integer BUS_W = BUS_BYTES * 8;

  ldm_gather #(
      .NRC        (NRC),
      .BUS_BYTES  (BUS_BYTES),
      .BURST_BOUND(BURST_BOUND),
      .NHAZ       (NHAZ)
  ) u_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_active     (rd_active),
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

  // MEMORY PORT RULES
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(mem_ar_id) && $stable(mem_ar_addr)
                                        && $stable(mem_ar_len));

  ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_ar_valid |-> mem_ar_addr % BUS_BYTES == 0);

  ar_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_ar_valid |-> (mem_ar_addr % BURST_BOUND) + (mem_ar_len + 1) * BUS_BYTES <= BURST_BOUND);

  // RESPONSE HOLD PER CLIENT
  genvar client;
  generate
    for (client = 0; client < NRC; client = client + 1) begin : g_client
      rsp_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_rsp_valid[client] && !rd_rsp_ready[client] |=> rd_rsp_valid[client]
              && $stable(rd_rsp_data[client*BUS_W+:BUS_W]) && $stable(rd_rsp_last[client])
              && $stable(rd_rsp_err[client]));
    end
  endgenerate

endmodule
