// Bag release, row address pipeline and lookup stream of the index fetcher.
module ldm_idx_rows (
    input wire clk,
    input wire rst_n,

    // JOB
    input wire        go,
    input wire        active,
    input wire        stop,
    input wire        job_abort,
    input wire [15:0] cfg_bags,
    input wire [15:0] cfg_start,
    input wire        cfg_weighted,
    input wire        cfg_fetch_rows,  // GATHER reads rows, BACKWARD only streams lookups
    input wire [31:0] cfg_row_base,
    input wire [15:0] cfg_stride,
    input wire [ 7:0] cfg_dim,

    // CHECKED BAGS
    input  wire        bag_valid,
    input  wire        bag_err,       // an offset word of the bag failed
    input  wire        bag_long,
    input  wire [ 5:0] bag_n,
    input  wire [23:0] bag_pos,
    output wire        bag_pop,
    input  wire [31:0] bag_err_addr,
    input  wire        vd_valid,
    input  wire        vd_err,
    input  wire [31:0] vd_addr,
    input  wire        vd_bad,
    input  wire [23:0] vd_pos,
    output wire        vd_pop,
    input  wire [15:0] idx_row,
    output wire        idx_pop,
    input  wire [15:0] wgt_value,
    output wire        wgt_pop,

    // ROW READ CLIENT
    output reg         row_req_valid,
    input  wire        row_req_ready,
    output reg  [31:0] row_req_addr,
    output reg  [ 8:0] row_req_bytes,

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
    output wire [15:0] lk_row,

    // REPORT
    output reg         fail,
    output reg  [ 7:0] fail_code,
    output reg  [23:0] fail_item,
    output reg  [31:0] fail_addr,
    output reg         rows_stop,
    output wire        rows_idle
);

  `include "ldm_defs.vh"

  localparam integer LK_DEPTH = 8;
  localparam integer LK_W = 114;

  // TOKEN KINDS
  localparam [1:0] TK_LOOKUP = 2'd0;
  localparam [1:0] TK_EMPTY = 2'd1;
  localparam [1:0] TK_END = 2'd2;

  // RELEASE STATE
  reg [16:0] rel_bag;  // next bag to release
  reg end_queued;
  reg cur_valid;
  reg [5:0] cur_n;
  reg [5:0] cur_left;
  reg [23:0] cur_pos;
  reg cur_first;
  reg [15:0] cur_bag;

  // TOKEN PIPELINE
  reg tk_valid_s0;
  reg [1:0] tk_kind_s0;
  reg [15:0] tk_row_s0;
  reg [15:0] tk_weight_s0;
  reg [5:0] tk_count_s0;
  reg tk_first_s0;
  reg tk_last_s0;
  reg [15:0] tk_bag_s0;
  reg [23:0] tk_pos_s0;
  reg tk_valid_s1;
  reg [1:0] tk_kind_s1;
  reg [15:0] tk_row_s1;
  reg [15:0] tk_weight_s1;
  reg [5:0] tk_count_s1;
  reg tk_first_s1;
  reg tk_last_s1;
  reg [15:0] tk_bag_s1;
  reg [23:0] tk_pos_s1;
  reg tk_valid_s2;
  reg [1:0] tk_kind_s2;
  reg [15:0] tk_row_s2;
  reg [15:0] tk_weight_s2;
  reg [5:0] tk_count_s2;
  reg tk_first_s2;
  reg tk_last_s2;
  reg [15:0] tk_bag_s2;
  reg [23:0] tk_pos_s2;
  wire [31:0] row_offset_s2;

  wire lk_full;
  wire lk_push;
  wire [LK_W-1:0] lk_push_data;
  wire [LK_W-1:0] lk_head;
  wire lk_fifo_empty;

  // Queue level read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(LK_DEPTH):0] lk_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire stall = (row_req_valid && !row_req_ready) || lk_full;
  wire adv = !stall;

  // RELEASE DECISION
  wire bag_fetched = !bag_err && !bag_long && (bag_n != 6'd0);
  wire bag_ready = bag_valid && (!bag_fetched || vd_valid);
  wire all_released = (rel_bag == {1'b0, cfg_bags});
  wire issue_lookup = adv && cur_valid && !stop;
  wire cur_ending = issue_lookup && (cur_left == 6'd1);
  wire decide = active && adv && !rows_stop && !end_queued;
  wire decide_idle = decide && !cur_valid;
  wire bag_good = bag_ready && bag_fetched && !vd_err && !vd_bad;

  // Empty bags and failures need the token slot, so they wait for an idle
  // lookup issue. A good bag loads as the previous one issues its last lookup.
  wire end_normal = decide_idle && all_released;
  wire end_stop = decide_idle && !all_released && stop;
  wire end_abort = decide_idle && !all_released && !stop && job_abort;
  wire check_now = decide_idle && !all_released && !stop && !job_abort && bag_ready;
  wire fail_err = check_now && bag_err;
  wire fail_long = check_now && !bag_err && bag_long;
  wire take_empty = check_now && !bag_err && !bag_long && (bag_n == 6'd0);
  wire fail_vd_err = check_now && bag_fetched && vd_err;
  wire fail_vd_bad = check_now && bag_fetched && !vd_err && vd_bad;
  wire        take_bag = decide && (!cur_valid || cur_ending) && !all_released && !stop &&
      !job_abort && bag_good;
  wire fail_check = fail_err || fail_long || fail_vd_err || fail_vd_bad;
  wire emit_end = end_normal || end_stop || end_abort || fail_check;

  assign bag_pop = take_empty || take_bag;
  assign vd_pop  = take_bag;
  assign idx_pop = issue_lookup;
  assign wgt_pop = issue_lookup && cfg_weighted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_bag    <= 17'd0;
      end_queued <= 1'b0;
      rows_stop  <= 1'b0;
      cur_valid  <= 1'b0;
      cur_n      <= 6'd0;
      cur_left   <= 6'd0;
      cur_pos    <= 24'd0;
      cur_first  <= 1'b0;
      cur_bag    <= 16'd0;
    end else if (go) begin
      rel_bag    <= {1'b0, cfg_start};
      end_queued <= 1'b0;
      rows_stop  <= 1'b0;
      cur_valid  <= 1'b0;
    end else begin
      if (emit_end) end_queued <= 1'b1;
      if (end_stop || end_abort || fail_check) rows_stop <= 1'b1;
      if (take_empty) rel_bag <= rel_bag + 17'd1;

      // A bus error elsewhere cuts the bag between two lookups.
      if (stop) cur_valid <= 1'b0;
      else if (take_bag) begin
        cur_valid <= 1'b1;
        cur_n     <= bag_n;
        cur_left  <= bag_n;
        cur_pos   <= bag_pos;
        cur_first <= 1'b1;
        cur_bag   <= rel_bag[15:0];
        rel_bag   <= rel_bag + 17'd1;
      end else if (issue_lookup) begin
        cur_left  <= cur_left - 6'd1;
        cur_pos   <= cur_pos + 24'd1;
        cur_first <= 1'b0;
        if (cur_ending) cur_valid <= 1'b0;
      end
    end
  end

  // FAILURE REPORT
  // An abort is not a failure of this unit. The command processor tells it
  // from the bag count, so a bus error met before the abort still wins.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail      <= 1'b0;
      fail_code <= LDM_ST_OK;
      fail_item <= 24'd0;
      fail_addr <= 32'd0;
    end else if (go) begin
      fail      <= 1'b0;
      fail_code <= LDM_ST_OK;
      fail_item <= 24'd0;
      fail_addr <= 32'd0;
    end else if (fail_err || fail_vd_err) begin
      fail      <= 1'b1;
      fail_code <= LDM_ST_READ_ERROR;
      fail_item <= {8'd0, rel_bag[15:0]};
      fail_addr <= fail_err ? bag_err_addr : vd_addr;
    end else if (fail_long) begin
      fail      <= 1'b1;
      fail_code <= LDM_ST_BAG_TOO_LONG;
      fail_item <= {8'd0, rel_bag[15:0]};
    end else if (fail_vd_bad) begin
      fail      <= 1'b1;
      fail_code <= LDM_ST_INDEX_RANGE;
      fail_item <= vd_pos;
    end
  end

  // STAGE 0, TOKEN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_s0 <= 1'b0;
      tk_kind_s0  <= TK_LOOKUP;
    end else if (go) begin
      tk_valid_s0 <= 1'b0;
    end else if (adv) begin
      tk_valid_s0 <= issue_lookup || take_empty || emit_end;
      if (issue_lookup) tk_kind_s0 <= TK_LOOKUP;
      else if (take_empty) tk_kind_s0 <= TK_EMPTY;
      else tk_kind_s0 <= TK_END;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      if (issue_lookup) begin
        tk_row_s0    <= idx_row;
        tk_weight_s0 <= cfg_weighted ? wgt_value : 16'd0;
        tk_count_s0  <= cur_n;
        tk_first_s0  <= cur_first;
        tk_last_s0   <= cur_left == 6'd1;
        tk_bag_s0    <= cur_bag;
        tk_pos_s0    <= cur_pos;
      end else begin
        tk_row_s0    <= 16'd0;
        tk_weight_s0 <= 16'd0;
        tk_count_s0  <= 6'd0;
        tk_first_s0  <= take_empty;
        tk_last_s0   <= take_empty;
        tk_bag_s0    <= rel_bag[15:0];
        tk_pos_s0    <= take_empty ? bag_pos : 24'd0;
      end
    end
  end

  // STAGES 1 AND 2, ROW OFFSET
  ldm_mul16 #(
      .A_SIGNED(0),
      .B_SIGNED(0)
  ) u_row_mul (
      .clk   (clk),
      .in_en (adv && cfg_fetch_rows && tk_valid_s0 && (tk_kind_s0 == TK_LOOKUP)),
      .mid_en(adv && cfg_fetch_rows && tk_valid_s1 && (tk_kind_s1 == TK_LOOKUP)),
      .a     (tk_row_s0),
      .b     (cfg_stride),
      .p     (row_offset_s2)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tk_valid_s1 <= 1'b0;
      tk_valid_s2 <= 1'b0;
      tk_kind_s1  <= TK_LOOKUP;
      tk_kind_s2  <= TK_LOOKUP;
    end else if (go) begin
      tk_valid_s1 <= 1'b0;
      tk_valid_s2 <= 1'b0;
    end else if (adv) begin
      tk_valid_s1 <= tk_valid_s0;
      tk_valid_s2 <= tk_valid_s1;
      tk_kind_s1  <= tk_kind_s0;
      tk_kind_s2  <= tk_kind_s1;
    end
  end

  always @(posedge clk) begin
    if (adv) begin
      tk_row_s1    <= tk_row_s0;
      tk_row_s2    <= tk_row_s1;
      tk_weight_s1 <= tk_weight_s0;
      tk_count_s1  <= tk_count_s0;
      tk_first_s1  <= tk_first_s0;
      tk_last_s1   <= tk_last_s0;
      tk_bag_s1    <= tk_bag_s0;
      tk_pos_s1    <= tk_pos_s0;
      tk_weight_s2 <= tk_weight_s1;
      tk_count_s2  <= tk_count_s1;
      tk_first_s2  <= tk_first_s1;
      tk_last_s2   <= tk_last_s1;
      tk_bag_s2    <= tk_bag_s1;
      tk_pos_s2    <= tk_pos_s1;
    end
  end

  // STAGE 3, ROW REQUEST AND LOOKUP ENTRY
  wire        out_lookup = adv && tk_valid_s2 && (tk_kind_s2 == TK_LOOKUP);
  wire        out_fetch = cfg_fetch_rows && (tk_kind_s2 == TK_LOOKUP);
  wire [31:0] out_addr = out_fetch ? cfg_row_base + row_offset_s2 : 32'd0;

  assign lk_push = adv && tk_valid_s2;
  assign lk_push_data = {
    tk_row_s2,
    tk_weight_s2,
    tk_count_s2,
    tk_first_s2,
    tk_last_s2,
    tk_kind_s2 == TK_EMPTY,
    tk_kind_s2 == TK_END,
    tk_bag_s2,
    tk_pos_s2,
    out_addr
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_req_valid <= 1'b0;
      row_req_addr  <= 32'd0;
      row_req_bytes <= 9'd0;
    end else begin
      if (row_req_ready) row_req_valid <= 1'b0;
      if (out_lookup && cfg_fetch_rows) begin
        row_req_valid <= 1'b1;
        row_req_addr  <= out_addr;
        row_req_bytes <= {cfg_dim, 1'b0};
      end
    end
  end

  ldm_idx_fifo #(
      .WIDTH(LK_W),
      .DEPTH(LK_DEPTH)
  ) u_lookup (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (go),
      .push_count(lk_push),
      .push_data (lk_push_data),
      .pop       (lk_valid && lk_ready),
      .head      (lk_head),
      .count     (lk_fifo_count),
      .empty     (lk_fifo_empty),
      .full      (lk_full)
  );

  assign lk_valid = !lk_fifo_empty;
  assign lk_row = lk_head[113:98];
  assign lk_weight = lk_head[97:82];
  assign lk_count = lk_head[81:76];
  assign lk_first = lk_head[75];
  assign lk_last = lk_head[74];
  assign lk_empty = lk_head[73];
  assign lk_end = lk_head[72];
  assign lk_bag = lk_head[71:56];
  assign lk_pos = lk_head[55:32];
  assign lk_addr = lk_head[31:0];

  assign rows_idle = end_queued && !tk_valid_s0 && !tk_valid_s1 && !tk_valid_s2 &&
      !row_req_valid && lk_fifo_empty;

endmodule
