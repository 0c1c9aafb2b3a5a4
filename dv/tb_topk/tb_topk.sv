// Unit testbench top of the delta unit and the top-k selector, driven from C++.
module tb_topk #(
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

    output                     cur_req_valid,
    input                      cur_req_ready,
    output [             31:0] cur_req_addr,
    output [              8:0] cur_req_bytes,
    input                      cur_rsp_valid,
    output                     cur_rsp_ready,
    input  [BUS_BYTES*8-1:0]   cur_rsp_data,
    input                      cur_rsp_last,
    input                      cur_rsp_err,

    output                     snap_req_valid,
    input                      snap_req_ready,
    output [             31:0] snap_req_addr,
    output [              8:0] snap_req_bytes,
    input                      snap_rsp_valid,
    output                     snap_rsp_ready,
    input  [BUS_BYTES*8-1:0]   snap_rsp_data,
    input                      snap_rsp_last,
    input                      snap_rsp_err,

    output                     res_req_valid,
    input                      res_req_ready,
    output [             31:0] res_req_addr,
    output [              8:0] res_req_bytes,
    input                      res_rsp_valid,
    output                     res_rsp_ready,
    input  [BUS_BYTES*8-1:0]   res_rsp_data,
    input                      res_rsp_last,
    input                      res_rsp_err,

    output                     rout_req_valid,
    input                      rout_req_ready,
    output [             31:0] rout_req_addr,
    output [              8:0] rout_req_bytes,
    output [             23:0] rout_req_item,
    output                     rout_req_more,
    output                     rout_req_barrier,
    output                     rout_dat_valid,
    input                      rout_dat_ready,
    output [BUS_BYTES*8-1:0]   rout_dat_data,
    output                     rout_dat_last,
    input                      rout_ack_valid,
    input                      rout_ack_err,

    output        se_valid,
    input         se_ready,
    output [20:0] se_index,
    output [31:0] se_acc,
    output        se_end,

    output        dfb_done,
    output        dfb_fail,
    output [ 7:0] dfb_code,
    output [23:0] dfb_item,
    output [31:0] dfb_addr,
    output [ 3:0] dfb_client,
    output [20:0] dfb_nan,
    output        dfb_busy,
    output        topk_done,
    output        topk_fail,
    output [ 7:0] topk_code,
    output [23:0] topk_item,
    output [31:0] topk_addr,
    output [ 2:0] topk_passes,
    output        topk_busy
);

  localparam integer KEY_LANES = BUS_BYTES / 4;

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
  wire                    dfb_ram_sel;
  wire                    topk_ram_sel;

  ldm_dfb #(
      .ELEM_FMT (ELEM_FMT),
      .BUS_BYTES(BUS_BYTES)
  ) u_dfb (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_go          (job_go),
      .job_op          (job_op),
      .job_desc        (job_desc),
      .job_tdesc       (job_tdesc),
      .job_abort       (job_abort),
      .job_stop        (job_stop),
      .cur_req_valid   (cur_req_valid),
      .cur_req_ready   (cur_req_ready),
      .cur_req_addr    (cur_req_addr),
      .cur_req_bytes   (cur_req_bytes),
      .cur_rsp_valid   (cur_rsp_valid),
      .cur_rsp_ready   (cur_rsp_ready),
      .cur_rsp_data    (cur_rsp_data),
      .cur_rsp_last    (cur_rsp_last),
      .cur_rsp_err     (cur_rsp_err),
      .snap_req_valid  (snap_req_valid),
      .snap_req_ready  (snap_req_ready),
      .snap_req_addr   (snap_req_addr),
      .snap_req_bytes  (snap_req_bytes),
      .snap_rsp_valid  (snap_rsp_valid),
      .snap_rsp_ready  (snap_rsp_ready),
      .snap_rsp_data   (snap_rsp_data),
      .snap_rsp_last   (snap_rsp_last),
      .snap_rsp_err    (snap_rsp_err),
      .res_req_valid   (res_req_valid),
      .res_req_ready   (res_req_ready),
      .res_req_addr    (res_req_addr),
      .res_req_bytes   (res_req_bytes),
      .res_rsp_valid   (res_rsp_valid),
      .res_rsp_ready   (res_rsp_ready),
      .res_rsp_data    (res_rsp_data),
      .res_rsp_last    (res_rsp_last),
      .res_rsp_err     (res_rsp_err),
      .rout_req_valid  (rout_req_valid),
      .rout_req_ready  (rout_req_ready),
      .rout_req_addr   (rout_req_addr),
      .rout_req_bytes  (rout_req_bytes),
      .rout_req_item   (rout_req_item),
      .rout_req_more   (rout_req_more),
      .rout_req_barrier(rout_req_barrier),
      .rout_dat_valid  (rout_dat_valid),
      .rout_dat_ready  (rout_dat_ready),
      .rout_dat_data   (rout_dat_data),
      .rout_dat_last   (rout_dat_last),
      .rout_ack_valid  (rout_ack_valid),
      .rout_ack_err    (rout_ack_err),
      .ent_start       (1'b0),
      .ent_valid       (1'b0),
      .ent_ready       (),
      .ent_end         (1'b0),
      .ent_index       (21'd0),
      .ent_value       (32'd0),
      .mtab_req_valid  (),
      .mtab_req_ready  (1'b0),
      .mtab_req_addr   (),
      .mtab_req_bytes  (),
      .mtab_req_item   (),
      .mtab_req_row_elem(),
      .mtab_req_row_dim(),
      .mtab_req_more   (),
      .mtab_req_barrier(),
      .mtab_dat_valid  (),
      .mtab_dat_ready  (1'b0),
      .mtab_dat_data   (),
      .mtab_dat_last   (),
      .mtab_ack_valid  (1'b0),
      .mtab_ack_err    (1'b0),
      .msnap_req_valid (),
      .msnap_req_ready (1'b0),
      .msnap_req_addr  (),
      .msnap_req_bytes (),
      .msnap_req_item  (),
      .msnap_req_row_elem(),
      .msnap_req_row_dim(),
      .msnap_req_more  (),
      .msnap_req_barrier(),
      .msnap_dat_valid (),
      .msnap_dat_ready (1'b0),
      .msnap_dat_data  (),
      .msnap_dat_last  (),
      .msnap_ack_valid (1'b0),
      .msnap_ack_err   (1'b0),
      .kv_valid        (kv_valid),
      .kv_ready        (kv_ready),
      .kv_end          (kv_end),
      .kv_pass         (kv_pass),
      .kv_last         (kv_last),
      .kv_mask         (kv_mask),
      .kv_index        (kv_index),
      .kv_key          (kv_key),
      .kv_acc          (kv_acc),
      .tk_granted      (tk_granted),
      .tk_final_known  (tk_final_known),
      .tk_final        (tk_final),
      .dfb_done        (dfb_done),
      .dfb_fail        (dfb_fail),
      .dfb_code        (dfb_code),
      .dfb_item        (dfb_item),
      .dfb_addr        (dfb_addr),
      .dfb_client      (dfb_client),
      .dfb_nan         (dfb_nan),
      .dfb_busy        (dfb_busy),
      .dfb_ram_sel     (dfb_ram_sel)
  );

  ldm_topk #(
      .BUS_BYTES(BUS_BYTES)
  ) u_topk (
      .clk           (clk),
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
      .topk_addr     (topk_addr),
      .topk_passes   (topk_passes),
      .topk_busy     (topk_busy),
      .topk_ram_sel  (topk_ram_sel)
  );

  // CHANNEL RULES
  se_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      se_valid && !se_ready |=> se_valid && $stable(se_index) && $stable(se_acc) && $stable(se_end));

  kv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      kv_valid && !kv_ready |=> kv_valid && $stable(kv_end) && $stable(kv_pass) && $stable(kv_last)
                                && $stable(kv_mask) && $stable(kv_index) && $stable(kv_key)
                                && $stable(kv_acc));

  cur_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_req_valid && !cur_req_ready |=> cur_req_valid && $stable(cur_req_addr)
                                          && $stable(cur_req_bytes));

  snap_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_req_valid && !snap_req_ready |=> snap_req_valid && $stable(snap_req_addr)
                                            && $stable(snap_req_bytes));

  res_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_req_valid && !res_req_ready |=> res_req_valid && $stable(res_req_addr)
                                          && $stable(res_req_bytes));

  rout_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rout_req_valid && !rout_req_ready |=> rout_req_valid && $stable(rout_req_addr)
                                            && $stable(rout_req_bytes) && $stable(rout_req_item)
                                            && $stable(rout_req_more) && $stable(rout_req_barrier));

  rout_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rout_dat_valid && !rout_dat_ready |=> rout_dat_valid && $stable(rout_dat_data)
                                            && $stable(rout_dat_last));

  se_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) se_valid |-> !$isunknown({se_end, se_index}));

  reports_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(dfb_done && $past(dfb_done))
                                                       && !(topk_done && $past(topk_done)));

endmodule
