// Unit testbench top of the deduplicator and the gradient accumulator, driven from C++.
module tb_slot #(
    parameter integer ELEM_FMT = 0,
    parameter integer LANES    = 2,
    parameter integer BUS_W    = 32
) (
    input clk,
    input rst_n,

    input         job_go,
    input [  3:0] job_op,
    input [511:0] job_desc,
    input [511:0] job_tdesc,
    input         job_abort,
    input         job_stop,

    input         lk_valid,
    output        lk_ready,
    input  [15:0] lk_weight,
    input  [ 5:0] lk_count,
    input         lk_first,
    input         lk_last,
    input         lk_empty,
    input         lk_end,
    input  [15:0] lk_bag,
    input  [23:0] lk_pos,
    input  [31:0] lk_addr,
    input  [15:0] lk_row,

    output             gr_req_valid,
    input              gr_req_ready,
    output [     31:0] gr_req_addr,
    output [      8:0] gr_req_bytes,
    input              gr_rsp_valid,
    output             gr_rsp_ready,
    input  [BUS_W-1:0] gr_rsp_data,
    input              gr_rsp_last,
    input              gr_rsp_err,

    input          s_axis_tvalid,
    output         s_axis_tready,
    input  [127:0] s_axis_tdata,
    input          s_axis_tlast,
    input          flush,
    output         stream_err,

    output        so_valid,
    output        so_ready,
    output        so_kind,
    output [ 7:0] so_slot,
    output [15:0] so_row,
    output        so_first,
    output        so_flush,
    output [15:0] so_bag,
    output [ 4:0] so_pos,
    output        so_end,

    output                ro_valid,
    input                 ro_ready,
    output [        15:0] ro_row,
    output [         7:0] ro_slot,
    output [LANES*32-1:0] ro_data,
    output                ro_first,
    output                ro_last,
    output                ro_flush,
    output                ro_end,

    input       sf_valid,
    input [7:0] sf_slot,
    input       sf_ok,

    output        dd_done,
    output        dd_fail,
    output [ 7:0] dd_code,
    output [23:0] dd_item,
    output [15:0] dd_count,
    output [ 4:0] dd_lookup,
    output        dd_slots_busy,
    output        gacc_done,
    output        gacc_fail,
    output [23:0] gacc_item,
    output [31:0] gacc_addr
);

  // CHANNELS BETWEEN THE UNITS
  wire                gq_valid;
  wire                gq_ready;
  wire [        15:0] gq_bag;
  wire                gd_valid;
  wire                gd_err;
  wire [        15:0] so_weight;
  wire [         5:0] so_count;
  wire                so_last;

  // GRADIENT STREAM PORT
  wire                gs_go;
  wire                gs_stop;
  wire [         7:0] gs_dim;
  wire [        15:0] gs_start;
  wire [        15:0] gs_bags;
  wire                gs_valid;
  wire                gs_ready;
  wire [LANES*32-1:0] gs_data;
  wire                gs_last;
  wire [        15:0] gs_bag;
  wire                gs_err;
  wire [        15:0] gs_err_bag;
  wire                gs_busy;
  wire                gs_done;

  // UNUSED STATUS
  wire [         2:0] dd_table;
  wire                dd_table_valid;
  wire                dd_busy;
  wire                dd_ram_sel;
  wire                gacc_busy;
  wire                gacc_ram_sel;

  ldm_idx_dedup u_dedup (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_go        (job_go),
      .job_op        (job_op),
      .job_desc      (job_desc),
      .job_tdesc     (job_tdesc),
      .job_abort     (job_abort),
      .job_stop      (job_stop),
      .lk_valid      (lk_valid),
      .lk_ready      (lk_ready),
      .lk_weight     (lk_weight),
      .lk_count      (lk_count),
      .lk_first      (lk_first),
      .lk_last       (lk_last),
      .lk_empty      (lk_empty),
      .lk_end        (lk_end),
      .lk_bag        (lk_bag),
      .lk_pos        (lk_pos),
      .lk_addr       (lk_addr),
      .lk_row        (lk_row),
      .gq_valid      (gq_valid),
      .gq_ready      (gq_ready),
      .gq_bag        (gq_bag),
      .gr_valid      (gd_valid),
      .gr_err        (gd_err),
      .so_valid      (so_valid),
      .so_ready      (so_ready),
      .so_kind       (so_kind),
      .so_slot       (so_slot),
      .so_row        (so_row),
      .so_first      (so_first),
      .so_flush      (so_flush),
      .so_weight     (so_weight),
      .so_count      (so_count),
      .so_bag        (so_bag),
      .so_pos        (so_pos),
      .so_last       (so_last),
      .so_end        (so_end),
      .sf_valid      (sf_valid),
      .sf_slot       (sf_slot),
      .sf_ok         (sf_ok),
      .dd_count      (dd_count),
      .dd_lookup     (dd_lookup),
      .dd_slots_busy (dd_slots_busy),
      .dd_table      (dd_table),
      .dd_table_valid(dd_table_valid),
      .dd_done       (dd_done),
      .dd_fail       (dd_fail),
      .dd_code       (dd_code),
      .dd_item       (dd_item),
      .dd_busy       (dd_busy),
      .dd_ram_sel    (dd_ram_sel)
  );

  ldm_gacc #(
      .ELEM_FMT(ELEM_FMT),
      .LANES   (LANES),
      .BUS_W   (BUS_W)
  ) u_gacc (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_go        (job_go),
      .job_op        (job_op),
      .job_desc      (job_desc),
      .job_tdesc     (job_tdesc),
      .job_abort     (job_abort),
      .job_stop      (job_stop),
      .job_failed    (1'b0),
      .grad_req_valid(gr_req_valid),
      .grad_req_ready(gr_req_ready),
      .grad_req_addr (gr_req_addr),
      .grad_req_bytes(gr_req_bytes),
      .grad_rsp_valid(gr_rsp_valid),
      .grad_rsp_ready(gr_rsp_ready),
      .grad_rsp_data (gr_rsp_data),
      .grad_rsp_last (gr_rsp_last),
      .grad_rsp_err  (gr_rsp_err),
      .gs_go         (gs_go),
      .gs_stop       (gs_stop),
      .gs_dim        (gs_dim),
      .gs_start      (gs_start),
      .gs_bags       (gs_bags),
      .gs_valid      (gs_valid),
      .gs_ready      (gs_ready),
      .gs_data       (gs_data),
      .gs_last       (gs_last),
      .gs_bag        (gs_bag),
      .gs_err        (gs_err),
      .gs_err_bag    (gs_err_bag),
      .gs_busy       (gs_busy),
      .gs_done       (gs_done),
      .gq_valid      (gq_valid),
      .gq_ready      (gq_ready),
      .gq_bag        (gq_bag),
      .gr_valid      (gd_valid),
      .gr_err        (gd_err),
      .so_valid      (so_valid),
      .so_ready      (so_ready),
      .so_kind       (so_kind),
      .so_slot       (so_slot),
      .so_row        (so_row),
      .so_first      (so_first),
      .so_flush      (so_flush),
      .so_weight     (so_weight),
      .so_count      (so_count),
      .so_bag        (so_bag),
      .so_pos        (so_pos),
      .so_last       (so_last),
      .so_end        (so_end),
      .ro_valid      (ro_valid),
      .ro_ready      (ro_ready),
      .ro_row        (ro_row),
      .ro_slot       (ro_slot),
      .ro_data       (ro_data),
      .ro_first      (ro_first),
      .ro_last       (ro_last),
      .ro_flush      (ro_flush),
      .ro_end        (ro_end),
      .gacc_done     (gacc_done),
      .gacc_fail     (gacc_fail),
      .gacc_item     (gacc_item),
      .gacc_addr     (gacc_addr),
      .gacc_busy     (gacc_busy),
      .gacc_ram_sel  (gacc_ram_sel)
  );

  // GRADIENT SOURCE OF THE BUILD
  // LB takes the gradients from the stream port, which runs here with the
  // accumulator's clock. LQ reads them on the client above.
  generate
    if (ELEM_FMT != 0) begin : g_stream
      ldm_axis_in u_axis_in (
          .clk           (clk),
          .clk_free      (clk),
          .rst_n         (rst_n),
          .job_go        (gs_go),
          .job_stop      (gs_stop),
          .cfg_dim       (gs_dim),
          .cfg_start     (gs_start),
          .cfg_bags      (gs_bags),
          .flush         (flush),
          .s_axis_tvalid (s_axis_tvalid),
          .s_axis_tready (s_axis_tready),
          .s_axis_tdata  (s_axis_tdata),
          .s_axis_tlast  (s_axis_tlast),
          .grad_valid    (gs_valid),
          .grad_ready    (gs_ready),
          .grad_data     (gs_data),
          .grad_last     (gs_last),
          .grad_bag      (gs_bag),
          .stream_err    (gs_err),
          .stream_err_bag(gs_err_bag),
          .in_busy       (gs_busy),
          .in_done       (gs_done)
      );
    end else begin : g_memory
      assign s_axis_tready = 1'b0;
      assign gs_valid      = 1'b0;
      assign gs_data       = {(LANES * 32) {1'b0}};
      assign gs_last       = 1'b0;
      assign gs_bag        = 16'd0;
      assign gs_err        = 1'b0;
      assign gs_err_bag    = 16'd0;
      assign gs_busy       = 1'b0;
      assign gs_done       = 1'b0;
    end
  endgenerate

  // The command processor stops the job on this pulse.
  assign stream_err = gs_err;

  // BENCH-SIDE PROTOCOL CHECKS
  // The optimizer stand-in is C++, so its side of the channels is checked here.
  property p_ro_stable;
    @(posedge clk) disable iff (!rst_n) ro_valid && !ro_ready |=> ro_valid && $stable(
        {ro_row, ro_slot, ro_data, ro_first, ro_last, ro_flush, ro_end}
    );
  endproperty
  a_ro_stable :
  assert property (p_ro_stable)
  else $error("read-out changed while it waited");

  property p_so_stable;
    @(posedge clk) disable iff (!rst_n) so_valid && !so_ready |=> so_valid && $stable(
        {so_kind, so_slot, so_row, so_first, so_flush, so_bag, so_end}
    );
  endproperty
  a_so_stable :
  assert property (p_so_stable)
  else $error("slot operation changed while it waited");

  property p_gq_stable;
    @(posedge clk) disable iff (!rst_n) gq_valid && !gq_ready |=> gq_valid && $stable(
        gq_bag
    );
  endproperty
  a_gq_stable :
  assert property (p_gq_stable)
  else $error("gradient request changed while it waited");

  property p_grad_req_stable;
    @(posedge clk) disable iff (!rst_n) gr_req_valid && !gr_req_ready |=> gr_req_valid && $stable(
        {gr_req_addr, gr_req_bytes}
    );
  endproperty
  a_grad_req_stable :
  assert property (p_grad_req_stable)
  else $error("gradient read request changed while it waited");

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !ro_valid && !so_valid && !gr_req_valid && !dd_done && !gacc_done)
  else $error("an output handshake is active in reset");

endmodule
