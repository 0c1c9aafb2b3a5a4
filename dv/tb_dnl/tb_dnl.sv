// Unit testbench top of the downlink decoder, driven from C++.
module tb_dnl #(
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

    output                   pk_req_valid,
    input                    pk_req_ready,
    output [           31:0] pk_req_addr,
    output [            8:0] pk_req_bytes,
    input                    pk_rsp_valid,
    output                   pk_rsp_ready,
    input  [BUS_BYTES*8-1:0] pk_rsp_data,
    input                    pk_rsp_last,
    input                    pk_rsp_err,

    output        ent_start,
    output        ent_valid,
    input         ent_ready,
    output        ent_end,
    output [20:0] ent_index,
    output [31:0] ent_value,

    output        dnl_done,
    output        dnl_fail,
    output [ 7:0] dnl_code,
    output [23:0] dnl_item,
    output [31:0] dnl_addr,
    output [ 3:0] dnl_client,
    output [ 7:0] dnl_reason,
    output [20:0] dnl_count,
    output        dnl_busy
);

  ldm_dnl #(
      .ELEM_FMT (ELEM_FMT),
      .BUS_BYTES(BUS_BYTES)
  ) u_dnl (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_go      (job_go),
      .job_op      (job_op),
      .job_desc    (job_desc),
      .job_tdesc   (job_tdesc),
      .job_abort   (job_abort),
      .job_stop    (job_stop),
      .pk_req_valid(pk_req_valid),
      .pk_req_ready(pk_req_ready),
      .pk_req_addr (pk_req_addr),
      .pk_req_bytes(pk_req_bytes),
      .pk_rsp_valid(pk_rsp_valid),
      .pk_rsp_ready(pk_rsp_ready),
      .pk_rsp_data (pk_rsp_data),
      .pk_rsp_last (pk_rsp_last),
      .pk_rsp_err  (pk_rsp_err),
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

  // CHANNEL RULES
  pk_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_req_valid && !pk_req_ready |=> pk_req_valid && $stable(pk_req_addr)
                                        && $stable(pk_req_bytes));

  pk_req_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({pk_req_valid, pk_rsp_ready, ent_start, ent_valid, dnl_done, dnl_busy}));

  ent_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ent_valid && !ent_ready && !job_stop && !job_abort |=>
          (ent_valid && $stable(ent_end) && $stable(ent_index) && $stable(ent_value))
          || job_stop || job_abort);

  ent_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      ent_valid |-> !$isunknown({ent_end, ent_index, ent_value}));

  // REPORT
  start_single :
  assert property (@(posedge clk) disable iff (!rst_n) ent_start |=> !ent_start);

  done_single :
  assert property (@(posedge clk) disable iff (!rst_n) dnl_done |=> !dnl_done);

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      dnl_done |-> !$isunknown({dnl_fail, dnl_code, dnl_item, dnl_addr, dnl_client, dnl_reason,
                                dnl_count}));

endmodule
