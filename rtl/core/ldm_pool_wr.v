// Pooled-vector write-out for int16 rows: mean scaling and write requests.
module ldm_pool_wr #(
    parameter integer LANES  = 2,
    parameter integer ADDR_W = 6
) (
    input wire clk,
    input wire rst_n,
    input wire go,

    // JOB
    input wire [31:0] cfg_pooled,
    input wire [ 7:0] cfg_dim,
    input wire        cfg_mean,
    input wire        halt,        // start no new write

    // FINISHED BAGS
    input  wire        rec_valid,
    input  wire [15:0] rec_bag,
    input  wire [ 5:0] rec_count,
    input  wire        rec_buf,
    input  wire        rec_empty,
    output wire        rec_pop,
    output reg  [ 1:0] buf_free,

    // LANE READ-OUT
    output wire [   LANES-1:0] rd_en,
    output wire                rd_buf,
    output wire [  ADDR_W-1:0] rd_addr,
    input  wire [LANES*32-1:0] rd_data,

    // WRITE CLIENT
    output reg         out_req_valid,
    input  wire        out_req_ready,
    output reg  [31:0] out_req_addr,
    output reg  [ 8:0] out_req_bytes,
    output reg  [23:0] out_req_item,
    output wire        out_dat_valid,
    input  wire        out_dat_ready,
    output wire [31:0] out_dat_data,
    output wire        out_dat_last,
    input  wire        out_ack_valid,
    input  wire        out_ack_err,

    // COMPLETION
    output wire        bag_done,
    output wire        bag_error,
    output wire [15:0] ack_bag,
    output wire        wr_idle
);

  localparam integer LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam integer CHUNK = 64;  // int32 elements in a 256-byte request
  localparam integer ACK_DEPTH = 8;
  localparam integer ACK_W = 17;  // last, bag
  localparam integer DAT_DEPTH = 8;
  localparam integer PIPE = 4;  // read to queue push

  // STATES
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_BASE1 = 2'd1;
  localparam [1:0] S_BASE2 = 2'd2;
  localparam [1:0] S_RUN = 2'd3;

  reg [1:0] state;
  reg [15:0] cur_bag;
  reg [5:0] cur_count;
  reg cur_buf;
  reg cur_empty;
  reg [31:0] cur_base;
  reg [8:0] req_elem;  // next element to request
  reg [8:0] cov_elem;  // elements covered by accepted requests
  reg [8:0] rd_elem;  // next element to read
  reg req_last;  // the pending request ends the bag
  wire [31:0] base_offset;

  wire [8:0] dim = {1'b0, cfg_dim};
  wire [8:0] req_left = dim - req_elem;
  wire [8:0] req_words = (req_left < CHUNK[8:0]) ? req_left : CHUNK[8:0];

  // ACK QUEUE
  wire ack_push = out_req_valid && out_req_ready;
  wire [ACK_W-1:0] ack_head;
  wire ack_empty;
  wire [$clog2(ACK_DEPTH):0] ack_count;

  // DATA QUEUE
  wire dat_push;
  wire [32:0] dat_push_data;
  wire [32:0] dat_head;
  wire dat_empty;
  wire [$clog2(DAT_DEPTH):0] dat_count;

  // Queue fill flags read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire ack_full;
  wire dat_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ PIPELINE
  reg [PIPE-1:0] p_valid;
  reg [LANE_W-1:0] lane_p0;
  reg [LANE_W-1:0] lane_p1;
  reg [2:0] ctl_p0;  // chunk last, empty bag, mean scale
  reg [2:0] ctl_p1;
  reg [2:0] ctl_p2;
  reg [2:0] ctl_p3;

  // FLOW
  wire req_slot = !out_req_valid || out_req_ready;
  wire ack_space = ({{(32 - $clog2(
      ACK_DEPTH
  ) - 1) {1'b0}}, ack_count} + {31'd0, out_req_valid}) < ACK_DEPTH;
  wire issue_req = (state == S_RUN) && !halt && (req_elem < dim) && req_slot && ack_space;
  wire [3:0]  in_flight = {3'd0, p_valid[0]} + {3'd0, p_valid[1]} + {3'd0, p_valid[2]} +
                          {3'd0, p_valid[3]};
  wire dat_space = ({{(4 - $clog2(DAT_DEPTH)) {1'b0}}, dat_count} + in_flight) < DAT_DEPTH[4:0];
  wire read_go = (state == S_RUN) && (rd_elem < cov_elem) && dat_space;
  wire bag_read = read_go && (rd_elem == dim - 9'd1);
  wire run_end = (state == S_RUN) && (rd_elem == dim) && (req_elem == dim);
  wire run_drop = (state == S_RUN) && halt && !out_req_valid && (rd_elem == cov_elem);
  wire take = (state == S_IDLE) && rec_valid && !halt;

  assign rec_pop = (state == S_IDLE) && rec_valid;

  // BAG SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      cur_bag   <= 16'd0;
      cur_count <= 6'd0;
      cur_buf   <= 1'b0;
      cur_empty <= 1'b0;
      cur_base  <= 32'd0;
      req_elem  <= 9'd0;
      cov_elem  <= 9'd0;
      rd_elem   <= 9'd0;
      buf_free  <= 2'b00;
    end else if (go) begin
      state    <= S_IDLE;
      buf_free <= 2'b00;
    end else begin
      buf_free <= 2'b00;
      if (bag_read) buf_free[cur_buf] <= 1'b1;
      case (state)
        S_IDLE: begin
          if (take) begin
            cur_bag   <= rec_bag;
            cur_count <= rec_count;
            cur_buf   <= rec_buf;
            cur_empty <= rec_empty;
            state     <= S_BASE1;
          end
        end
        S_BASE1: state <= S_BASE2;
        S_BASE2: begin
          cur_base <= cfg_pooled + (base_offset << 2);
          req_elem <= 9'd0;
          cov_elem <= 9'd0;
          rd_elem  <= 9'd0;
          state    <= S_RUN;
        end
        default: begin
          if (issue_req) req_elem <= req_elem + req_words;
          if (ack_push) cov_elem <= cov_elem + {2'b00, out_req_bytes[8:2]};
          if (read_go) rd_elem <= rd_elem + 9'd1;
          if (run_end || run_drop) state <= S_IDLE;
        end
      endcase
    end
  end

  // Bag base offset, bag x dim
  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_base_mul (
      .clk   (clk),
      .in_en (take),
      .mid_en(state == S_BASE1),
      .a     (rec_bag),
      .b     ({8'd0, cfg_dim}),
      .p     (base_offset)
  );

  // WRITE REQUESTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_req_valid <= 1'b0;
      out_req_addr  <= 32'd0;
      out_req_bytes <= 9'd0;
      out_req_item  <= 24'd0;
      req_last      <= 1'b0;
    end else begin
      if (out_req_ready) out_req_valid <= 1'b0;
      if (issue_req) begin
        out_req_valid <= 1'b1;
        out_req_addr  <= cur_base + {21'd0, req_elem, 2'b00};
        out_req_bytes <= {req_words[6:0], 2'b00};
        out_req_item  <= {8'd0, cur_bag};
        req_last      <= (req_elem + req_words) == dim;
      end
    end
  end

  // LANE READS
  wire [LANE_W-1:0] rd_lane;
  generate
    if (LANES > 1) begin : g_multi
      assign rd_lane = rd_elem[LANE_W-1:0];
      assign rd_addr = rd_elem[LANE_W+ADDR_W-1:LANE_W];
    end else begin : g_single
      assign rd_lane = 1'b0;
      assign rd_addr = rd_elem[ADDR_W-1:0];
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rd
      assign rd_en[lane] = read_go && !cur_empty && (rd_lane == lane);
    end
  endgenerate
  assign rd_buf = cur_buf;

  // A bag of one lookup keeps its sum, because R[1] does not fit 16 bits.
  wire chunk_last = (rd_elem[5:0] == 6'd63) || (rd_elem == dim - 9'd1);
  wire scale_on = cfg_mean && (cur_count > 6'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid <= {PIPE{1'b0}};
    else if (go) p_valid <= {PIPE{1'b0}};
    else p_valid <= {p_valid[PIPE-2:0], read_go};
  end

  always @(posedge clk) begin
    if (read_go) begin
      lane_p0 <= rd_lane;
      ctl_p0  <= {chunk_last, cur_empty, scale_on};
    end
    if (p_valid[0]) begin
      lane_p1 <= lane_p0;
      ctl_p1  <= ctl_p0;
    end
    if (p_valid[1]) ctl_p2 <= ctl_p1;
    if (p_valid[2]) ctl_p3 <= ctl_p2;
  end

  // MEAN SCALE
  // out = (acc x R[n] + 2^15) >> 16 is formed as hi x R + ((lo x R + 2^15) >> 16)
  // with acc = hi x 2^16 + lo, so two 16 x 16 products cover the 48-bit one.
  reg  [15:0] recip;
  wire [31:0] acc_p1 = rd_data[lane_p1*32+:32];
  wire        scale_p1 = p_valid[1] && ctl_p1[0] && !ctl_p1[1];
  wire [31:0] prod_high;
  // Bits below the rounding position cannot change the result.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] prod_low;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [31:0] acc_p2;
  reg  [31:0] acc_p3;

  always @(*) begin
    case (cur_count)
      6'd2: recip = 16'd32768;
      6'd3: recip = 16'd21845;
      6'd4: recip = 16'd16384;
      6'd5: recip = 16'd13107;
      6'd6: recip = 16'd10923;
      6'd7: recip = 16'd9362;
      6'd8: recip = 16'd8192;
      6'd9: recip = 16'd7282;
      6'd10: recip = 16'd6554;
      6'd11: recip = 16'd5958;
      6'd12: recip = 16'd5461;
      6'd13: recip = 16'd5041;
      6'd14: recip = 16'd4681;
      6'd15: recip = 16'd4369;
      6'd16: recip = 16'd4096;
      6'd17: recip = 16'd3855;
      6'd18: recip = 16'd3641;
      6'd19: recip = 16'd3449;
      6'd20: recip = 16'd3277;
      6'd21: recip = 16'd3121;
      6'd22: recip = 16'd2979;
      6'd23: recip = 16'd2849;
      6'd24: recip = 16'd2731;
      6'd25: recip = 16'd2621;
      6'd26: recip = 16'd2521;
      6'd27: recip = 16'd2427;
      6'd28: recip = 16'd2341;
      6'd29: recip = 16'd2260;
      6'd30: recip = 16'd2185;
      6'd31: recip = 16'd2114;
      6'd32: recip = 16'd2048;
      default: recip = 16'd0;
    endcase
  end

  ldm_mul16 #(
      .A_SIGNED(1),
      .B_SIGNED(0)
  ) u_mean_high (
      .clk   (clk),
      .in_en (scale_p1),
      .mid_en(p_valid[2] && ctl_p2[0] && !ctl_p2[1]),
      .a     (acc_p1[31:16]),
      .b     (recip),
      .p     (prod_high)
  );

  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_mean_low (
      .clk   (clk),
      .in_en (scale_p1),
      .mid_en(p_valid[2] && ctl_p2[0] && !ctl_p2[1]),
      .a     (acc_p1[15:0]),
      .b     (recip),
      .p     (prod_low)
  );

  always @(posedge clk) begin
    if (p_valid[1] && !ctl_p1[0] && !ctl_p1[1]) acc_p2 <= acc_p1;
    if (p_valid[2] && !ctl_p2[0] && !ctl_p2[1]) acc_p3 <= acc_p2;
  end

  wire [16:0] low_round = {1'b0, prod_low[31:16]} + {16'd0, prod_low[15]};
  wire [31:0] scaled = prod_high + {15'd0, low_round};
  wire [31:0] value_p3 = ctl_p3[1] ? 32'd0 : ctl_p3[0] ? scaled : acc_p3;

  assign dat_push = p_valid[3];
  assign dat_push_data = {ctl_p3[2], value_p3};

  ldm_idx_fifo #(
      .WIDTH(33),
      .DEPTH(DAT_DEPTH)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(dat_push),
      .push_data (dat_push_data),
      .pop       (out_dat_valid && out_dat_ready),
      .head      (dat_head),
      .count     (dat_count),
      .empty     (dat_empty),
      .full      (dat_full)
  );

  assign out_dat_valid = !dat_empty;
  assign out_dat_data  = dat_head[31:0];
  assign out_dat_last  = dat_head[32];

  // ACKNOWLEDGEMENTS
  ldm_idx_fifo #(
      .WIDTH(ACK_W),
      .DEPTH(ACK_DEPTH)
  ) u_ack (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(ack_push),
      .push_data ({req_last, out_req_item[15:0]}),
      .pop       (out_ack_valid),
      .head      (ack_head),
      .count     (ack_count),
      .empty     (ack_empty),
      .full      (ack_full)
  );

  assign bag_done = out_ack_valid && !out_ack_err && ack_head[16];
  assign bag_error = out_ack_valid && out_ack_err;
  assign ack_bag = ack_head[15:0];

  assign wr_idle = (state == S_IDLE) && (p_valid == {PIPE{1'b0}}) && dat_empty &&
      !out_req_valid && ack_empty;

endmodule
