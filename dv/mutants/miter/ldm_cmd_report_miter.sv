// Miter of the command processor's report select against a mutated copy, for row write error tags that name a row.
module ldm_cmd_report_miter (
    input logic [3:0] cur_op,
    input logic job_go,
    input logic wr_err_clear,
    input logic idx_done,
    input logic idx_fail,
    input logic [7:0] idx_code,
    input logic [23:0] idx_item,
    input logic [31:0] idx_addr,
    input logic pool_done,
    input logic pool_fail,
    input logic [7:0] pool_code,
    input logic [23:0] pool_item,
    input logic [31:0] pool_addr,
    input logic dd_done,
    input logic dd_fail,
    input logic [7:0] dd_code,
    input logic [23:0] dd_item,
    input logic gr_fail,
    input logic gr_stream,
    input logic opt_fail,
    input logic [7:0] opt_code,
    input logic [23:0] opt_item,
    input logic [31:0] opt_addr,
    input logic [3:0] opt_client,
    input logic dnl_done,
    input logic dnl_fail,
    input logic [7:0] dnl_code,
    input logic [23:0] dnl_item,
    input logic [31:0] dnl_addr,
    input logic [3:0] dnl_client,
    input logic dfb_done,
    input logic dfb_fail,
    input logic [7:0] dfb_code,
    input logic [23:0] dfb_item,
    input logic [31:0] dfb_addr,
    input logic [3:0] dfb_client,
    input logic topk_done,
    input logic topk_fail,
    input logic [7:0] topk_code,
    input logic [23:0] topk_item,
    input logic wr_err_valid,
    input logic [27:0] wr_err_tag,
    input logic [31:0] wr_err_addr
);

  `include "ldm_defs.vh"

  // BOTH COPIES
  logic cap_valid[2];
  logic [7:0] cap_code[2];
  logic [23:0] cap_item[2];
  logic cap_bus[2];
  logic cap_write[2];
  logic [3:0] cap_client[2];
  logic [31:0] cap_addr[2];
  logic cap_gradient[2];
  logic cap_packet[2];
  logic cap_row_write[2];
  logic stop_event[2];

  ldm_cmd_report u_gold (
      .cur_op(cur_op),
      .job_go(job_go),
      .wr_err_clear(wr_err_clear),
      .idx_done(idx_done),
      .idx_fail(idx_fail),
      .idx_code(idx_code),
      .idx_item(idx_item),
      .idx_addr(idx_addr),
      .pool_done(pool_done),
      .pool_fail(pool_fail),
      .pool_code(pool_code),
      .pool_item(pool_item),
      .pool_addr(pool_addr),
      .dd_done(dd_done),
      .dd_fail(dd_fail),
      .dd_code(dd_code),
      .dd_item(dd_item),
      .gr_fail(gr_fail),
      .gr_stream(gr_stream),
      .opt_fail(opt_fail),
      .opt_code(opt_code),
      .opt_item(opt_item),
      .opt_addr(opt_addr),
      .opt_client(opt_client),
      .dnl_done(dnl_done),
      .dnl_fail(dnl_fail),
      .dnl_code(dnl_code),
      .dnl_item(dnl_item),
      .dnl_addr(dnl_addr),
      .dnl_client(dnl_client),
      .dfb_done(dfb_done),
      .dfb_fail(dfb_fail),
      .dfb_code(dfb_code),
      .dfb_item(dfb_item),
      .dfb_addr(dfb_addr),
      .dfb_client(dfb_client),
      .topk_done(topk_done),
      .topk_fail(topk_fail),
      .topk_code(topk_code),
      .topk_item(topk_item),
      .wr_err_valid(wr_err_valid),
      .wr_err_tag(wr_err_tag),
      .wr_err_addr(wr_err_addr),
      .cap_valid(cap_valid[0]),
      .cap_code(cap_code[0]),
      .cap_item(cap_item[0]),
      .cap_bus(cap_bus[0]),
      .cap_write(cap_write[0]),
      .cap_client(cap_client[0]),
      .cap_addr(cap_addr[0]),
      .cap_gradient(cap_gradient[0]),
      .cap_packet(cap_packet[0]),
      .cap_row_write(cap_row_write[0]),
      .stop_event(stop_event[0])
  );

  ldm_cmd_report_mutant u_mutant (
      .cur_op(cur_op),
      .job_go(job_go),
      .wr_err_clear(wr_err_clear),
      .idx_done(idx_done),
      .idx_fail(idx_fail),
      .idx_code(idx_code),
      .idx_item(idx_item),
      .idx_addr(idx_addr),
      .pool_done(pool_done),
      .pool_fail(pool_fail),
      .pool_code(pool_code),
      .pool_item(pool_item),
      .pool_addr(pool_addr),
      .dd_done(dd_done),
      .dd_fail(dd_fail),
      .dd_code(dd_code),
      .dd_item(dd_item),
      .gr_fail(gr_fail),
      .gr_stream(gr_stream),
      .opt_fail(opt_fail),
      .opt_code(opt_code),
      .opt_item(opt_item),
      .opt_addr(opt_addr),
      .opt_client(opt_client),
      .dnl_done(dnl_done),
      .dnl_fail(dnl_fail),
      .dnl_code(dnl_code),
      .dnl_item(dnl_item),
      .dnl_addr(dnl_addr),
      .dnl_client(dnl_client),
      .dfb_done(dfb_done),
      .dfb_fail(dfb_fail),
      .dfb_code(dfb_code),
      .dfb_item(dfb_item),
      .dfb_addr(dfb_addr),
      .dfb_client(dfb_client),
      .topk_done(topk_done),
      .topk_fail(topk_fail),
      .topk_code(topk_code),
      .topk_item(topk_item),
      .wr_err_valid(wr_err_valid),
      .wr_err_tag(wr_err_tag),
      .wr_err_addr(wr_err_addr),
      .cap_valid(cap_valid[1]),
      .cap_code(cap_code[1]),
      .cap_item(cap_item[1]),
      .cap_bus(cap_bus[1]),
      .cap_write(cap_write[1]),
      .cap_client(cap_client[1]),
      .cap_addr(cap_addr[1]),
      .cap_gradient(cap_gradient[1]),
      .cap_packet(cap_packet[1]),
      .cap_row_write(cap_row_write[1]),
      .stop_event(stop_event[1])
  );

  // ENVIRONMENT
  // The optimizer's write requests carry a row number, as the command
  // processor's checker asserts (a_row_capture_item).
  wire [LDM_CLIW-1:0] client = wr_err_tag[LDM_TAGW-1:LDM_ITEMW];
  wire row_client = (client == LDM_WC_OROW[LDM_CLIW-1:0]) || (client == LDM_WC_OSTATE[LDM_CLIW-1:0]);

  always @* begin
    if (wr_err_valid && row_client) assume (wr_err_tag[23:16] == 8'd0);
    assert (cap_valid[0] == cap_valid[1]);
    assert (cap_code[0] == cap_code[1]);
    assert (cap_item[0] == cap_item[1]);
    assert (cap_bus[0] == cap_bus[1]);
    assert (cap_write[0] == cap_write[1]);
    assert (cap_client[0] == cap_client[1]);
    assert (cap_addr[0] == cap_addr[1]);
    assert (cap_gradient[0] == cap_gradient[1]);
    assert (cap_packet[0] == cap_packet[1]);
    assert (cap_row_write[0] == cap_row_write[1]);
    assert (stop_event[0] == stop_event[1]);
  end

endmodule
