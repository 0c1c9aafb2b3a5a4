// Descriptor fetch and FENCE polls on read client 0.
module ldm_cmd_fetch #(
    parameter integer        BUS_W         = 32,
    parameter integer        POOLED_OUT    = 1,
    parameter integer        INT_OPTIMIZER = 1,
    parameter         [15:0] JOBS          = 16'h007E
) (
    input wire clk,
    input wire rst_n,

    // ENTRY REQUESTS
    input wire        fetch_start,
    input wire [15:0] fetch_index,
    input wire [31:0] fetch_addr,
    input wire [31:0] cfg_tdesc_base,
    input wire [12:0] cfg_upq_slot,
    input wire        take,
    input wire        discard,

    // FENCE POLLS
    input  wire        poll_start,
    input  wire [31:0] poll_addr,
    output reg         poll_done,
    output reg  [31:0] poll_word,
    output reg         poll_err,

    // FETCHED ENTRY
    output wire         fe_idle,
    output wire         fe_ready,
    output reg  [ 15:0] fe_index,
    output wire [ 25:0] fe_entry,     // descriptor address [31:6]
    output reg  [511:0] fe_desc,
    output reg  [511:0] fe_tdesc,
    output reg  [  7:0] fe_code,
    output reg  [ 31:0] fe_err_addr,
    output reg          fe_op_valid,  // control word arrived without a bus error

    // READ CLIENT
    output reg              rc_req_valid,
    input  wire             rc_req_ready,
    output reg  [     31:0] rc_req_addr,
    output reg  [      8:0] rc_req_bytes,
    input  wire             rc_rsp_valid,
    output reg              rc_rsp_ready,
    input  wire [BUS_W-1:0] rc_rsp_data,
    input  wire             rc_rsp_last,
    input  wire             rc_rsp_err
);

  `include "ldm_defs.vh"
  `include "ldm_desc.vh"

  localparam integer BUS_BYTES = BUS_W / 8;
  localparam integer DESC_BEATS = LDM_DESC_BYTES / BUS_BYTES;
  localparam integer BEAT_W = $clog2(DESC_BEATS);
  localparam integer OWED_W = BEAT_W + 2;

  // STATES
  localparam [2:0] FE_IDLE = 3'd0;
  localparam [2:0] FE_RUN = 3'd1;
  localparam [2:0] FE_CHECK = 3'd2;
  localparam [2:0] FE_READY = 3'd3;
  localparam [2:0] FE_DRAIN = 3'd4;
  localparam [2:0] FE_POLL = 3'd5;

  reg [2:0] state;
  reg [BEAT_W:0] beat;  // top bit selects the table descriptor
  reg [OWED_W-1:0] owed;  // words of accepted or pending requests still to come
  reg need_table;
  reg read_failed;
  reg [31:0] table_addr;
  reg [31:0] fe_addr;

  wire rsp = rc_rsp_valid && rc_rsp_ready;
  wire req_taken = rc_req_valid && rc_req_ready;

  // CONTROL WORD ON ARRIVAL
  // The table descriptor is requested as soon as the control word is in,
  // unless the job is a FENCE or the control word already fails its checks.
  wire [31:0] word0 = rc_rsp_data[31:0];
  wire [3:0] word0_op = word0[LDM_CTRL_OP_LSB+:LDM_CTRL_OP_W];
  wire [2:0] word0_table = word0[LDM_CTRL_TABLE_LSB+:LDM_CTRL_TABLE_W];
  wire word0_known = (word0_op >= LDM_OP_GATHER) && (word0_op <= LDM_OP_MERGE);
  wire word0_clean = ((word0 & ~LDM_CTRL_USED_MASK) == 32'd0) &&
      (word0[LDM_CTRL_POOL_LSB+:LDM_CTRL_POOL_W] != 2'd3);
  wire word0_table_job = word0_known && word0_clean && (word0_op != LDM_OP_FENCE);

  wire first_word = (state == FE_RUN) && rsp && (beat == 0);
  wire issue_desc = (state == FE_IDLE) && fetch_start;
  wire issue_table = first_word && !rc_rsp_err && word0_table_job && !discard;
  wire issue_poll = (state == FE_IDLE) && poll_start && !fetch_start;

  wire [31:0] next_table_addr = cfg_tdesc_base + {23'd0, word0_table, 6'd0};
  localparam [BEAT_W:0] LAST_DESC_BEAT = {1'b0, {BEAT_W{1'b1}}};
  localparam [BEAT_W:0] LAST_TABLE_BEAT = {(BEAT_W + 1) {1'b1}};
  wire last_word = (state == FE_RUN) && rsp &&
      (beat == (need_table ? LAST_TABLE_BEAT : LAST_DESC_BEAT));

  // OUTSTANDING WORDS
  wire [OWED_W-1:0] owed_add = (issue_desc || issue_table) ? DESC_BEATS[OWED_W-1:0] :
      issue_poll ? {{(OWED_W - 1) {1'b0}}, 1'b1} : {OWED_W{1'b0}};
  wire [OWED_W-1:0] owed_next = owed + owed_add - {{(OWED_W - 1) {1'b0}}, rsp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= {OWED_W{1'b0}};
    end else begin
      owed <= owed_next;
    end
  end

  // REQUEST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_req_valid <= 1'b0;
      rc_req_addr  <= 32'd0;
      rc_req_bytes <= 9'd0;
    end else if (issue_desc) begin
      rc_req_valid <= 1'b1;
      rc_req_addr  <= fetch_addr;
      rc_req_bytes <= LDM_DESC_BYTES[8:0];
    end else if (issue_table) begin
      rc_req_valid <= 1'b1;
      rc_req_addr  <= next_table_addr;
      rc_req_bytes <= LDM_DESC_BYTES[8:0];
    end else if (issue_poll) begin
      rc_req_valid <= 1'b1;
      rc_req_addr  <= poll_addr;
      rc_req_bytes <= 9'd4;
    end else if (req_taken) begin
      rc_req_valid <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rc_rsp_ready <= 1'b0;
    end else begin
      rc_rsp_ready <= 1'b1;
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FE_IDLE;
    end else begin
      case (state)
        FE_IDLE: begin
          if (issue_desc) state <= FE_RUN;
          else if (issue_poll) state <= FE_POLL;
        end
        FE_RUN: begin
          if (discard) state <= (owed_next == {OWED_W{1'b0}}) ? FE_IDLE : FE_DRAIN;
          else if (last_word) state <= FE_CHECK;
        end
        FE_CHECK: state <= discard ? FE_IDLE : FE_READY;
        FE_READY: begin
          if (take || discard) state <= FE_IDLE;
        end
        FE_DRAIN: begin
          if (owed_next == {OWED_W{1'b0}}) state <= FE_IDLE;
        end
        FE_POLL: begin
          if (rsp) state <= FE_IDLE;
        end
        default:  state <= FE_IDLE;
      endcase
    end
  end

  // FETCH PROGRESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat        <= {(BEAT_W + 1) {1'b0}};
      need_table  <= 1'b0;
      read_failed <= 1'b0;
      table_addr  <= 32'd0;
      fe_index    <= 16'd0;
      fe_addr     <= 32'd0;
      fe_err_addr <= 32'd0;
      fe_op_valid <= 1'b0;
    end else if (issue_desc) begin
      beat        <= {(BEAT_W + 1) {1'b0}};
      need_table  <= 1'b0;
      read_failed <= 1'b0;
      fe_index    <= fetch_index;
      fe_addr     <= fetch_addr;
      fe_err_addr <= 32'd0;
      fe_op_valid <= 1'b0;
    end else if ((state == FE_RUN) && rsp) begin
      beat <= beat + 1'b1;
      if (issue_table) begin
        need_table <= 1'b1;
        table_addr <= next_table_addr;
      end
      if (first_word) begin
        fe_op_valid <= !rc_rsp_err;
      end
      if (rc_rsp_err && !read_failed) begin
        read_failed <= 1'b1;
        fe_err_addr <= beat[BEAT_W] ? table_addr : fe_addr;
      end
    end
  end

  // DESCRIPTOR BUFFERS
  // Data only, written word by word and never read before a fetch fills it.
  always @(posedge clk) begin
    if ((state == FE_RUN) && rsp) begin
      if (beat[BEAT_W]) begin
        fe_tdesc[beat[BEAT_W-1:0]*BUS_W+:BUS_W] <= rc_rsp_data;
      end else begin
        fe_desc[beat[BEAT_W-1:0]*BUS_W+:BUS_W] <= rc_rsp_data;
      end
    end
  end

  // CHECKS
  wire [7:0] check_code;

  ldm_cmd_check #(
      .POOLED_OUT   (POOLED_OUT),
      .INT_OPTIMIZER(INT_OPTIMIZER),
      .JOBS         (JOBS)
  ) u_check (
      .desc    (fe_desc),
      .tdesc   (fe_tdesc),
      .upq_slot(cfg_upq_slot),
      .code    (check_code)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_code <= LDM_ST_OK;
    end else if (state == FE_CHECK) begin
      fe_code <= read_failed ? LDM_ST_READ_ERROR : check_code;
    end
  end

  // FENCE POLL RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poll_done <= 1'b0;
      poll_word <= 32'd0;
      poll_err  <= 1'b0;
    end else begin
      poll_done <= (state == FE_POLL) && rsp;
      if ((state == FE_POLL) && rsp) begin
        poll_word <= rc_rsp_data[31:0];
        poll_err  <= rc_rsp_err;
      end
    end
  end

  assign fe_entry = fe_addr[31:6];
  assign fe_idle  = (state == FE_IDLE);
  assign fe_ready = (state == FE_READY);

  wire unused_ok = &{1'b0, rc_rsp_last};

endmodule
