// Cover points of the read engine: reorder slots, reservation, return order, hazard holds and announced writes.
module ldm_gather_cov #(
    parameter integer NRC  = 9,
    parameter integer CNTW = 5,
    parameter integer NHAZ = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [   NRC-1:0] cand_valid,
    input wire [   NRC-1:0] slot_ok,
    input wire [   NRC-1:0] haz_hit_q,
    input wire [   NRC-1:0] head_new,
    input wire [NRC*32-1:0] range_lo,
    input wire [NRC*32-1:0] range_hi,
    input wire [  NHAZ-1:0] haz_next,
    input wire [      31:0] haz_next_lo,
    input wire [      31:0] haz_next_hi,
    input wire [       7:0] slot_busy,
    input wire [  CNTW-1:0] free_count,

    input wire       mem_ar_valid,
    input wire       mem_ar_ready,
    input wire [2:0] mem_ar_id,
    input wire       mem_r_valid,
    input wire       mem_r_ready,
    input wire [2:0] mem_r_id,
    input wire       mem_r_last
);

  localparam integer NSLOT = 8;

  // RETURN ORDER
  // older[i] holds the IDs whose address was taken before that of ID i and
  // whose last beat has not returned yet.
  reg     [NSLOT-1:0] pending;
  reg     [NSLOT-1:0] older                                  [0:NSLOT-1];
  wire                ar_take = mem_ar_valid && mem_ar_ready;
  wire                r_take = mem_r_valid && mem_r_ready;
  wire                r_done = r_take && mem_r_last;
  integer             s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {NSLOT{1'b0}};
      for (s = 0; s < NSLOT; s = s + 1) older[s] <= {NSLOT{1'b0}};
    end else begin
      for (s = 0; s < NSLOT; s = s + 1) begin
        if (r_done) older[s][mem_r_id] <= 1'b0;
      end
      if (r_done) pending[mem_r_id] <= 1'b0;
      if (ar_take) begin
        pending[mem_ar_id] <= 1'b1;
        older[mem_ar_id]   <= pending & ~(r_done ? (8'd1 << mem_r_id) : 8'd0);
      end
    end
  end

  wire out_of_order = r_take && (older[mem_r_id] != {NSLOT{1'b0}});

  // SLOTS AND RESERVATION
  wire reserve_hold = |(cand_valid & ~slot_ok & ~haz_hit_q) && (free_count != {CNTW{1'b0}});

  // WRITE ANNOUNCED AS A HEAD LOADS
  // A head loaded at an edge shows head_new in the next cycle, so the write
  // accepted in the loading cycle is kept for one cycle.
  reg announced;
  reg [31:0] announced_lo;
  reg [31:0] announced_hi;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced    <= 1'b0;
      announced_lo <= 32'd0;
      announced_hi <= 32'd0;
    end else begin
      announced    <= |haz_next;
      announced_lo <= haz_next_lo;
      announced_hi <= haz_next_hi;
    end
  end

  reg [NRC-1:0] head_over_announced;

  always @* begin
    for (k = 0; k < NRC; k = k + 1) begin
      head_over_announced[k] = (range_lo[32*k+:32] <= announced_hi) && (announced_lo <= range_hi[32*k+:32]);
    end
  end

  wire [NRC-1:0] head_loaded = head_new & cand_valid;

  c_gather_slots_all :
  cover property (@(posedge clk) disable iff (!rst_n) slot_busy == 8'hFF);
  c_gather_reserve_hold :
  cover property (@(posedge clk) disable iff (!rst_n) reserve_hold);
  c_gather_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) out_of_order);
  c_gather_hazard_hold :
  cover property (@(posedge clk) disable iff (!rst_n) |(cand_valid & haz_hit_q));
  c_gather_announce_head_load :
  cover property (@(posedge clk) disable iff (!rst_n) announced && (|head_loaded));
  c_gather_announce_head_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) announced && (|(head_loaded & head_over_announced)));

endmodule

bind ldm_gather ldm_gather_cov #(
    .NRC (NRC),
    .CNTW(CNTW),
    .NHAZ(NHAZ)
) u_ldm_gather_cov (.*);
