// Bound checker for one bfloat16 pooling lane: element spacing, buffer ports and pipelines.
module ldm_pool_lane_bf16_chk #(
    parameter integer ADDR_W = 5,
    parameter integer READ_STAGE = 4,
    parameter integer TERM_STAGE = 6,
    parameter integer WRITE_STAGE = 9
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 cfg_weighted,
    input wire                 in_en,
    input wire [WRITE_STAGE:1] en,
    input wire                 read_buf,
    input wire                 read_first,
    input wire [   ADDR_W-1:0] term_addr,
    input wire                 term_buf,
    input wire                 term_first,
    input wire                 out_rd_en,
    input wire                 out_rd_buf,
    input wire                 product_valid,
    input wire                 sum_valid,
    input wire [         31:0] weight_s1,
    input wire                 late1_valid,
    input wire                 hit0,
    input wire                 hit1,
    input wire                 hit2,
    input wire                 stored0,
    input wire                 stored1
);

  reg reset_seen;
  reg past_valid;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  // RESET STATE
  // The stage valids and the accumulator's source selects are control state,
  // so each must be cleared by the reset and not by the first elements. The
  // lane clock is gated off in reset, so they are checked at its first edge.
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen && !past_valid |-> en == '0 && !late1_valid && !hit0 && !hit1 && !hit2 && !stored0 &&
                                    !stored1);

  // RECENT ADDS
  reg [1:0] recent_valid;
  reg [ADDR_W:0] recent_key[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= 2'b00;
    end else begin
      recent_valid <= {recent_valid[0], en[TERM_STAGE]};
    end
  end

  always @(posedge clk) begin
    recent_key[0] <= {term_buf, term_addr};
    recent_key[1] <= recent_key[0];
  end

  // ELEMENT SPACING
  // A sum that is still inside the adder cannot be forwarded, so an element
  // must not reach the add while its address is one or two adds behind.
  a_element_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      en[TERM_STAGE] && !term_first |->
      !(recent_valid[0] && recent_key[0] == {term_buf, term_addr}) &&
      !(recent_valid[1] && recent_key[1] == {term_buf, term_addr}));

  // BUFFER PORTS
  a_no_read_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(out_rd_en && en[READ_STAGE] && !read_first && out_rd_buf == read_buf));

  // PIPELINES
  a_sum_with_its_element :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid == en[WRITE_STAGE]);

  a_product_with_its_element :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> en[TERM_STAGE] && cfg_weighted);

  // OPERAND ISOLATION
  a_weight_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      in_en && cfg_weighted
  ) |-> $stable(
      weight_s1
  ));

endmodule

bind ldm_pool_lane_bf16 ldm_pool_lane_bf16_chk #(
    .ADDR_W(ADDR_W),
    .READ_STAGE(READ_STAGE),
    .TERM_STAGE(TERM_STAGE),
    .WRITE_STAGE(WRITE_STAGE)
) u_ldm_pool_lane_bf16_chk (.*);
