// LB gradient source: whole bags from the gradient stream port into the bag buffer.
module ldm_gacc_stream #(
    parameter integer LANES = 4,
    parameter integer GBUF  = 2,  // bags held
    parameter integer GSW   = 1,
    parameter integer GGW   = 5   // group index bits of one bag
) (
    input wire clk,
    input wire rst_n,

    // JOB
    input wire go,
    input wire active,
    input wire halt,    // the job stops, so every beat is dropped
    input wire drain,   // no further request will come

    // GRADIENT REQUESTS
    input  wire        gq_valid,
    output reg         gq_ready,
    input  wire [15:0] gq_bag,

    // STREAM PORT
    input  wire                gs_valid,
    output reg                 gs_ready,
    input  wire [LANES*32-1:0] gs_data,
    input  wire                gs_last,
    input  wire [        15:0] gs_bag,
    input  wire                gs_err,      // malformed packet, pulse
    input  wire [        15:0] gs_err_bag,
    input  wire                gs_busy,     // the port holds or still owes beats of the job

    // GRADIENT ARRIVALS
    output reg gr_valid,

    // BUFFER USE
    input  wire                buf_rd_en,
    input  wire [ GSW+GGW-1:0] buf_rd_addr,
    output wire [LANES*32-1:0] buf_rd_data,
    output wire [    GBUF-1:0] buf_filled,
    input  wire                buf_release,

    // REPORT
    output reg         fail,
    output reg  [23:0] fail_item,
    output wire        idle,
    output wire        ram_sel
);

  localparam integer GROUPS = 1 << GGW;
  localparam integer DEPTH = GBUF * GROUPS;
  localparam integer CNTW = GSW + 1;

  // BAG SLOTS
  reg [15:0] slot_bag[0:GBUF-1];
  reg [GSW-1:0] alloc_ptr;
  reg [GSW-1:0] fill_ptr;
  reg [GSW-1:0] free_ptr;
  reg [CNTW-1:0] alloc_count;  // slots taken and not yet released
  reg [CNTW-1:0] wait_count;  // slots taken and not yet filled
  reg [GBUF-1:0] filled;
  reg [GGW-1:0] fill_group;

  wire gq_take = gq_valid && gq_ready;
  wire gq_keep = gq_take && !drain && !halt;
  wire beat_take = gs_valid && gs_ready;
  wire            beat_keep = beat_take && !halt && (wait_count != {CNTW{1'b0}}) &&
      (gs_bag == slot_bag[fill_ptr]);
  wire fill_close = beat_keep && gs_last;

  wire [CNTW-1:0] alloc_count_next = alloc_count + {{(CNTW - 1) {1'b0}}, gq_keep} -
      {{(CNTW - 1) {1'b0}}, buf_release};
  wire [CNTW-1:0] wait_count_next = wait_count + {{(CNTW - 1) {1'b0}}, gq_keep} -
      {{(CNTW - 1) {1'b0}}, fill_close};

  // A beat is taken only while a requested bag waits for it or nothing more
  // will be requested. Packets ahead of the oldest waiting bag belong to bags
  // with no lookup to apply and are dropped, because bags arrive in order.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr   <= {GSW{1'b0}};
      free_ptr    <= {GSW{1'b0}};
      alloc_count <= {CNTW{1'b0}};
      wait_count  <= {CNTW{1'b0}};
      gq_ready    <= 1'b0;
      gs_ready    <= 1'b0;
    end else if (go) begin
      alloc_ptr   <= {GSW{1'b0}};
      free_ptr    <= {GSW{1'b0}};
      alloc_count <= {CNTW{1'b0}};
      wait_count  <= {CNTW{1'b0}};
      gq_ready    <= 1'b1;
      gs_ready    <= 1'b0;
    end else begin
      if (gq_keep) alloc_ptr <= alloc_ptr + 1'b1;
      if (buf_release) free_ptr <= free_ptr + 1'b1;
      alloc_count <= alloc_count_next;
      wait_count  <= wait_count_next;
      gq_ready    <= active && (drain || halt || (alloc_count_next < GBUF[CNTW-1:0]));
      gs_ready    <= active && (drain || halt || (wait_count_next != {CNTW{1'b0}}));
    end
  end

  always @(posedge clk) begin
    if (gq_keep) slot_bag[alloc_ptr] <= gq_bag;
  end

  // FILL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ptr   <= {GSW{1'b0}};
      fill_group <= {GGW{1'b0}};
      filled     <= {GBUF{1'b0}};
      gr_valid   <= 1'b0;
      fail       <= 1'b0;
      fail_item  <= 24'd0;
    end else if (go) begin
      fill_ptr   <= {GSW{1'b0}};
      fill_group <= {GGW{1'b0}};
      filled     <= {GBUF{1'b0}};
      gr_valid   <= 1'b0;
      fail       <= 1'b0;
      fail_item  <= 24'd0;
    end else begin
      gr_valid <= fill_close;
      if (beat_keep) fill_group <= gs_last ? {GGW{1'b0}} : fill_group + 1'b1;
      if (fill_close) begin
        fill_ptr         <= fill_ptr + 1'b1;
        filled[fill_ptr] <= 1'b1;
      end
      if (buf_release) filled[free_ptr] <= 1'b0;
      if (gs_err && active && !fail) begin
        fail      <= 1'b1;
        fail_item <= {8'd0, gs_err_bag};
      end
    end
  end

  assign buf_filled = filled;

  // BAG BUFFER
  // A beat is one lane group, so one write fills every column.
  ldm_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(LANES * 32)
  ) u_ram (
      .clk    (clk),
      .wr_en  (beat_keep),
      .wr_addr({fill_ptr, fill_group}),
      .wr_data(gs_data),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd_data),
      .sel    (ram_sel)
  );

  assign idle = !gs_busy;

endmodule
