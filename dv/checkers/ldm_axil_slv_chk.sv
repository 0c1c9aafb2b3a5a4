// Bound checker for the AXI4-Lite slave: channel rules, one write and one read, register-port order.
module ldm_axil_slv_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        rg_sel,
    input wire        rg_valid,
    input wire        rg_write,
    input wire [11:0] rg_addr,
    input wire [31:0] rg_wdata,
    input wire [ 3:0] rg_wstrb,
    input wire        rg_done,
    input wire [31:0] rg_rdata,
    input wire        rg_err
);

  // Properties run from the second clock edge after a reset has been seen.
  // The simulation starts from random state, so earlier samples mean nothing.
  reg reset_seen;
  reg past_valid;

  initial begin
    reset_seen = 1'b0;
    past_valid = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      past_valid <= 1'b0;
    end else begin
      past_valid <= reset_seen;
    end
  end

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // RESET
  // Sampled on the falling edge, after the asynchronous reset has settled.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(negedge clk) !rst_n && reset_seen |-> !s_axil_awready && !s_axil_wready &&
                                                         !s_axil_arready && !s_axil_bvalid &&
                                                         !s_axil_rvalid && !rg_valid);
  /* verilator lint_on SYNCASYNCNET */

  // RESPONSE HANDSHAKES
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ));

  a_resp_codes :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      (s_axil_bresp == OKAY || s_axil_bresp == SLVERR) &&
      (s_axil_rresp == OKAY || s_axil_rresp == SLVERR));

  // REQUEST HANDSHAKES
  // The register master's side, checked here because the slave relies on it.
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      {s_axil_wdata, s_axil_wstrb}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // TRANSACTION MODEL
  // A half of the write, or the read, is open from its handshake until its response is taken.
  bit        wr_addr_open;
  bit        wr_data_open;
  bit        wr_accessed;
  bit [11:0] wr_addr;
  bit [31:0] wr_data;
  bit [ 3:0] wr_strb;
  bit        rd_open;
  bit        rd_accessed;
  bit [11:0] rd_addr;
  bit        rg_owed;
  bit        wr_first;  // the write became whole as the read was taken
  bit [ 1:0] wr_resp;
  bit [ 1:0] rd_resp;
  bit [31:0] rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_open <= 1'b0;
      wr_data_open <= 1'b0;
      wr_accessed  <= 1'b0;
      rd_open      <= 1'b0;
      rd_accessed  <= 1'b0;
      rg_owed      <= 1'b0;
      wr_first     <= 1'b0;
    end else begin
      if (aw_fire) begin
        wr_addr_open <= 1'b1;
        wr_addr      <= s_axil_awaddr & 12'hFFC;
      end else if (b_fire) begin
        wr_addr_open <= 1'b0;
      end
      if (w_fire) begin
        wr_data_open <= 1'b1;
        wr_data      <= s_axil_wdata;
        wr_strb      <= s_axil_wstrb;
      end else if (b_fire) begin
        wr_data_open <= 1'b0;
      end
      if (ar_fire) begin
        rd_open <= 1'b1;
        rd_addr <= s_axil_araddr & 12'hFFC;
      end else if (r_fire) begin
        rd_open <= 1'b0;
      end
      if (rg_valid && rg_write) begin
        wr_accessed <= 1'b1;
      end else if (b_fire) begin
        wr_accessed <= 1'b0;
      end
      if (rg_valid && !rg_write) begin
        rd_accessed <= 1'b1;
      end else if (r_fire) begin
        rd_accessed <= 1'b0;
      end
      if (rg_valid) begin
        rg_owed <= 1'b1;
      end else if (rg_done) begin
        rg_owed <= 1'b0;
      end
      if (ar_fire && (aw_fire || wr_addr_open) && (w_fire || wr_data_open) &&
          !(wr_addr_open && wr_data_open)) begin
        wr_first <= 1'b1;
      end else if (rg_valid && rg_write) begin
        wr_first <= 1'b0;
      end
      if (rg_done && rg_write) wr_resp <= rg_err ? SLVERR : OKAY;
      if (rg_done && !rg_write) begin
        rd_resp <= rg_err ? SLVERR : OKAY;
        rd_data <= rg_rdata;
      end
    end
  end

  a_one_write_address :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) aw_fire |-> !wr_addr_open);

  a_one_write_data :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) w_fire |-> !wr_data_open);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) ar_fire |-> !rd_open);

  // A free channel is offered again in the next cycle.
  a_aw_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !wr_addr_open && !aw_fire |=> s_axil_awready);

  a_w_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !wr_data_open && !w_fire |=> s_axil_wready);

  a_ar_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !rd_open && !ar_fire |=> s_axil_arready);

  // REGISTER PORT
  a_sel_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_valid |-> rg_sel);

  a_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_valid |=> !rg_valid);

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_valid |-> !rg_owed);

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rg_done |-> rg_owed);

  a_write_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      rg_valid && rg_write |-> wr_addr_open && wr_data_open && !wr_accessed &&
                              rg_addr == wr_addr && rg_wdata == wr_data && rg_wstrb == wr_strb);

  a_read_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      rg_valid && !rg_write |-> rd_open && !rd_accessed && rg_addr == rd_addr &&
                               rg_wstrb == 4'd0 && !wr_first);

  // RESPONSES
  a_b_after_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_bvalid |-> wr_addr_open && wr_data_open && wr_accessed && !(rg_owed && rg_write));

  a_r_after_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_rvalid |-> rd_open && rd_accessed && !(rg_owed && !rg_write));

  a_b_content :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_bvalid |-> s_axil_bresp == wr_resp);

  a_r_content :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      s_axil_rvalid |-> s_axil_rresp == rd_resp && s_axil_rdata == rd_data);

endmodule

bind ldm_axil_slv ldm_axil_slv_chk u_ldm_axil_slv_chk (.*);
