// Cover points of the command processor: every status code written back.
module ldm_cmd_cov (
    input wire clk,
    input wire rst_n,

    input wire       start_entry,
    input wire       fe_ok,
    input wire [3:0] fe_op,
    input wire       fe_wait,

    input wire       wc_req_valid,
    input wire       wc_req_ready,
    input wire [7:0] res_code
);

  `include "ldm_defs.vh"

  wire status = wc_req_valid && wc_req_ready;

  // A FENCE without WAIT completes here and never reaches the units.
  c_job_fence_nowait :
  cover property (@(posedge clk) disable iff (!rst_n) start_entry && fe_ok && (fe_op == LDM_OP_FENCE) && !fe_wait);

  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_OK));
  c_status_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_BAD_OPCODE));
  c_status_bad_field :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_BAD_FIELD));
  c_status_bad_table :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_BAD_TABLE));
  c_status_index_range :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_INDEX_RANGE));
  c_status_bag_too_long :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_BAG_TOO_LONG));
  c_status_table_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_TABLE_MISMATCH));
  c_status_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_READ_ERROR));
  c_status_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_WRITE_ERROR));
  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_ABORTED));
  c_status_fence_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_FENCE_TIMEOUT));
  c_status_stream_error :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_STREAM_ERROR));
  c_status_unsupported :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_UNSUPPORTED));
  c_status_bad_packet :
  cover property (@(posedge clk) disable iff (!rst_n) status && (res_code == LDM_ST_BAD_PACKET));

endmodule

bind ldm_cmd ldm_cmd_cov u_ldm_cmd_cov (.*);
