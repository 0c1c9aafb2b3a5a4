// Cover points of the command processor: every status code written back and row write errors over other failures.
module ldm_cmd_cov (
    input wire clk,
    input wire rst_n,

    input wire       start_entry,
    input wire       fe_ok,
    input wire [3:0] fe_op,
    input wire       fe_wait,

    input wire       wc_req_valid,
    input wire       wc_req_ready,
    input wire       job_go,
    input wire       job_abort,
    input wire       res_fail,
    input wire       res_write,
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


  // ROW WRITE ERROR OVER AN EARLIER FAILURE
  // The failure that the job held before its result turned to a row write
  // error, the last one before the change. An abort need not reach the result
  // before the units stop, so it counts from the abort request.
  reg       other_seen;
  reg [7:0] other_code;
  reg       abort_seen;
  reg       res_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_seen  <= 1'b0;
      other_code  <= 8'd0;
      abort_seen  <= 1'b0;
      res_write_q <= 1'b0;
    end else begin
      res_write_q <= res_write;
      if (job_go) begin
        other_seen <= 1'b0;
        abort_seen <= 1'b0;
      end else begin
        if (res_fail && !res_write) begin
          other_seen <= 1'b1;
          other_code <= res_code;
        end
        if (job_abort) abort_seen <= 1'b1;
      end
    end
  end

  wire write_rise = res_write && !res_write_q && !job_go;
  wire write_replaces = write_rise && other_seen;
  wire other_check = (other_code != LDM_ST_READ_ERROR) && (other_code != LDM_ST_STREAM_ERROR) &&
      (other_code != LDM_ST_ABORTED) && (other_code != LDM_ST_WRITE_ERROR);

  c_cmd_row_write_over_read :
  cover property (@(posedge clk) disable iff (!rst_n) write_replaces && (other_code == LDM_ST_READ_ERROR));
  c_cmd_row_write_over_stream :
  cover property (@(posedge clk) disable iff (!rst_n) write_replaces && (other_code == LDM_ST_STREAM_ERROR));
  c_cmd_row_write_over_check :
  cover property (@(posedge clk) disable iff (!rst_n) write_replaces && other_check);
  c_cmd_row_write_over_abort :
  cover property (@(posedge clk) disable iff (!rst_n) write_rise &&
                  (abort_seen || (other_seen && (other_code == LDM_ST_ABORTED))));

endmodule

bind ldm_cmd ldm_cmd_cov u_ldm_cmd_cov (.*);
