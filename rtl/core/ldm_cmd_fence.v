// FENCE poller that reads a memory word until it matches, times out or is aborted.
module ldm_cmd_fence (
    input wire clk,
    input wire rst_n,

    // JOB
    input  wire        start,
    input  wire [31:0] addr,
    input  wire [31:0] mask,
    input  wire [31:0] value,
    input  wire [23:0] interval,
    input  wire [23:0] limit,
    input  wire        abort_req,
    output reg         done,
    output reg  [ 7:0] code,
    output reg  [31:0] count,      // reads made
    output wire        waiting,

    // POLL READS
    output reg         poll_start,
    output reg  [31:0] poll_addr,
    input  wire        poll_done,
    input  wire [31:0] poll_word,
    input  wire        poll_err
);

  `include "ldm_defs.vh"

  localparam [1:0] FN_IDLE = 2'd0;
  localparam [1:0] FN_READ = 2'd1;
  localparam [1:0] FN_GAP = 2'd2;

  reg  [ 1:0] state;
  reg  [31:0] mask_q;
  reg  [31:0] value_q;
  reg  [23:0] interval_q;
  reg  [23:0] limit_q;
  reg  [23:0] gap;

  wire [31:0] count_next = count + 32'd1;
  wire        matched = (poll_word & mask_q) == value_q;
  wire        limit_hit = (limit_q != 24'd0) && (count_next == {8'd0, limit_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= FN_IDLE;
      mask_q     <= 32'd0;
      value_q    <= 32'd0;
      interval_q <= 24'd0;
      limit_q    <= 24'd0;
      gap        <= 24'd0;
      poll_addr  <= 32'd0;
      poll_start <= 1'b0;
      done       <= 1'b0;
      code       <= LDM_ST_OK;
      count      <= 32'd0;
    end else begin
      poll_start <= 1'b0;
      done       <= 1'b0;
      case (state)
        FN_IDLE: begin
          if (start) begin
            mask_q     <= mask;
            value_q    <= value;
            interval_q <= interval;
            limit_q    <= limit;
            poll_addr  <= addr;
            count      <= 32'd0;
            poll_start <= 1'b1;
            state      <= FN_READ;
          end
        end

        // An abort waits for the read in flight, and a match in that read wins.
        FN_READ: begin
          if (poll_done) begin
            count <= count_next;
            if (poll_err) begin
              done  <= 1'b1;
              code  <= LDM_ST_READ_ERROR;
              state <= FN_IDLE;
            end else if (matched) begin
              done  <= 1'b1;
              code  <= LDM_ST_OK;
              state <= FN_IDLE;
            end else if (limit_hit) begin
              done  <= 1'b1;
              code  <= LDM_ST_FENCE_TIMEOUT;
              state <= FN_IDLE;
            end else if (abort_req) begin
              done  <= 1'b1;
              code  <= LDM_ST_ABORTED;
              state <= FN_IDLE;
            end else if (interval_q == 24'd0) begin
              poll_start <= 1'b1;
            end else begin
              gap   <= interval_q;
              state <= FN_GAP;
            end
          end
        end

        FN_GAP: begin
          if (abort_req) begin
            done  <= 1'b1;
            code  <= LDM_ST_ABORTED;
            state <= FN_IDLE;
          end else if (gap == 24'd1) begin
            poll_start <= 1'b1;
            state      <= FN_READ;
          end else begin
            gap <= gap - 24'd1;
          end
        end

        default: state <= FN_IDLE;
      endcase
    end
  end

  assign waiting = (state != FN_IDLE);

endmodule
