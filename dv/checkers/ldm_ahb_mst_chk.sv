// Bound checker for the AHB-Lite master: AHB transfer rules and the memory port it serves.
module ldm_ahb_mst_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        mem_ar_valid,
    input wire        mem_ar_ready,
    input wire [ 2:0] mem_ar_id,
    input wire [31:0] mem_ar_addr,
    input wire [ 3:0] mem_ar_len,
    input wire        mem_r_valid,
    input wire        mem_r_ready,
    input wire [ 2:0] mem_r_id,
    input wire [31:0] mem_r_data,
    input wire        mem_r_last,
    input wire        mem_r_err,
    input wire        mem_aw_valid,
    input wire        mem_aw_ready,
    input wire [ 2:0] mem_aw_id,
    input wire [31:0] mem_aw_addr,
    input wire [ 3:0] mem_aw_len,
    input wire        mem_w_valid,
    input wire        mem_w_ready,
    input wire [31:0] mem_w_data,
    input wire [ 3:0] mem_w_strb,
    input wire        mem_w_last,
    input wire        mem_b_valid,
    input wire        mem_b_ready,
    input wire [ 2:0] mem_b_id,
    input wire        mem_b_err,
    input wire [31:0] haddr,
    input wire [ 1:0] htrans,
    input wire        hwrite,
    input wire [ 2:0] hsize,
    input wire [ 2:0] hburst,
    input wire [ 3:0] hprot,
    input wire        hmastlock,
    input wire [31:0] hwdata,
    input wire [31:0] hrdata,
    input wire        hready,
    input wire        hresp,
    input wire        r_push,
    input wire        r_room,
    input wire        b_push,
    input wire        b_room
);

  // The unit's clock is gated and stops during reset, so samples taken before
  // reset are stale until one edge has passed after it.
  reg past_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
    end
  end

  localparam [1:0] IDLE = 2'b00;
  localparam [1:0] BUSY = 2'b01;
  localparam [1:0] NONSEQ = 2'b10;
  localparam [1:0] SEQ = 2'b11;
  localparam [2:0] SINGLE = 3'b000;
  localparam [2:0] INCR = 3'b001;

  // RESET
  // The reset is sampled on the clock here only to check the outputs while it is held.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> htrans == IDLE && !mem_ar_ready && !mem_aw_ready &&
                                             !mem_w_ready && !mem_r_valid && !mem_b_valid);
  /* verilator lint_on SYNCASYNCNET */

  // RESPONSE QUEUES
  // Reads and write bursts are started only with room reserved for their responses.
  a_r_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) r_push |-> r_room);

  a_b_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) b_push |-> b_room);

  // FIXED SIGNALS
  a_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) hprot == 4'b0011 && !hmastlock);

  // WAIT STATES
  a_hold_address :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !hready && !hresp |=> $stable(
      {htrans, haddr, hwrite, hsize, hburst}
  ));

  a_error_cancel_only :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !hready && hresp |=> htrans == IDLE || $stable(
      {htrans, haddr, hwrite, hsize, hburst}
  ));

  // SIZE AND ALIGNMENT
  a_size :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      htrans[1] |-> hsize == 3'b010 || (hsize == 3'b001 && hburst == SINGLE && hwrite));

  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      htrans[1] |-> (hsize == 3'b010 ? haddr[1:0] == 2'b00 : !haddr[0]));

  a_seq_not_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) htrans == SEQ |-> haddr[9:0] != 10'd0);

  // BURST STATE
  // Tracked from address phases taken by the slave.
  bit        in_burst;
  bit        fixed_len;
  int        beats_left;
  bit [31:0] next_addr;
  bit [ 2:0] burst_size;
  bit [ 2:0] burst_type;
  bit        burst_write;
  bit        data_phase_write;
  bit        error_seen;

  function automatic int burst_beats(input bit [2:0] kind);
    case (kind)
      3'b010, 3'b011: return 4;
      3'b100, 3'b101: return 8;
      3'b110, 3'b111: return 16;
      default: return 1;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      fixed_len <= 1'b0;
      beats_left <= 0;
      data_phase_write <= 1'b0;
      error_seen <= 1'b0;
    end else begin
      if (hresp && !hready) error_seen <= 1'b1;
      if (hready) begin
        data_phase_write <= htrans[1] && hwrite;
        case (htrans)
          NONSEQ: begin
            a_defined_complete : assert (!in_burst || !fixed_len || beats_left == 0 || error_seen);
            in_burst <= (hburst != SINGLE);
            fixed_len <= (hburst != SINGLE && hburst != INCR);
            beats_left <= burst_beats(hburst) - 1;
            next_addr <= haddr + (32'd1 << hsize);
            burst_size <= hsize;
            burst_type <= hburst;
            burst_write <= hwrite;
            error_seen <= 1'b0;
            a_no_1k_cross :
            assert (hburst == SINGLE || hburst == INCR || int'(haddr[9:0]) + burst_beats(
                hburst
            ) * (1 << hsize) <= 1024);
          end
          SEQ: begin
            beats_left <= beats_left - 1;
            next_addr  <= haddr + (32'd1 << hsize);
          end
          IDLE: begin
            a_idle_complete : assert (!in_burst || !fixed_len || beats_left == 0 || error_seen);
            in_burst <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  a_seq_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      htrans == SEQ |-> in_burst && (!fixed_len || beats_left > 0) && haddr == next_addr &&
                        hsize == burst_size && hburst == burst_type && hwrite == burst_write);

  a_busy_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      htrans == BUSY |-> in_burst && (!fixed_len || beats_left > 0) && haddr == next_addr &&
                         hsize == burst_size && hburst == burst_type);

  a_hold_wdata :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) data_phase_write && !hready |=> $stable(
      hwdata
  ));

  // MEMORY PORT HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(
      {mem_ar_id, mem_ar_addr, mem_ar_len}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid && !mem_aw_ready |=> mem_aw_valid && $stable(
      {mem_aw_id, mem_aw_addr, mem_aw_len}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_w_valid && !mem_w_ready |=> mem_w_valid && $stable(
      {mem_w_data, mem_w_strb, mem_w_last}
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_r_valid && !mem_r_ready |=> mem_r_valid &&
      $stable(
      {mem_r_id, mem_r_data, mem_r_last, mem_r_err}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_b_valid && !mem_b_ready |=> mem_b_valid && $stable(
      {mem_b_id, mem_b_err}
  ));

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_ar_valid |-> mem_ar_addr[1:0] == 2'b00 && int'(mem_ar_addr[9:0]) + (int'(mem_ar_len) + 1) * 4 <= 1024);

  a_aw_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_aw_valid |-> mem_aw_addr[1:0] == 2'b00 && int'(mem_aw_addr[9:0]) + (int'(mem_aw_len) + 1) * 4 <= 1024);

  // Addresses and lengths are even, so a beat covers a word or one halfword.
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      mem_w_valid |-> mem_w_strb == 4'b1111 || mem_w_strb == 4'b0011 || mem_w_strb == 4'b1100);

  // RESPONSE ORDER
  // Every read burst returns len + 1 beats and every write burst one response, in order.
  int ar_q[$];
  int aw_q[$];
  int r_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      aw_q.delete();
      r_beat = 0;
    end else begin
      if (mem_ar_valid && mem_ar_ready) ar_q.push_back(int'({mem_ar_len, 1'b0, mem_ar_id}));
      if (mem_aw_valid && mem_aw_ready) aw_q.push_back(int'(mem_aw_id));
      if (mem_r_valid && mem_r_ready) begin
        a_r_expected : assert (ar_q.size() > 0);
        if (ar_q.size() > 0) begin
          a_r_id : assert (mem_r_id == ar_q[0][2:0]);
          a_r_last : assert (mem_r_last == (r_beat == int'(ar_q[0][7:4])));
          if (mem_r_last) begin
            void'(ar_q.pop_front());
            r_beat = 0;
          end else begin
            r_beat++;
          end
        end
      end
      if (mem_b_valid && mem_b_ready) begin
        a_b_expected : assert (aw_q.size() > 0);
        if (aw_q.size() > 0) begin
          a_b_id : assert (mem_b_id == aw_q[0][2:0]);
          void'(aw_q.pop_front());
        end
      end
    end
  end

endmodule

bind ldm_ahb_mst ldm_ahb_mst_chk u_ldm_ahb_mst_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mem_ar_valid(mem_ar_valid),
    .mem_ar_ready(mem_ar_ready),
    .mem_ar_id   (mem_ar_id),
    .mem_ar_addr (mem_ar_addr),
    .mem_ar_len  (mem_ar_len),
    .mem_r_valid (mem_r_valid),
    .mem_r_ready (mem_r_ready),
    .mem_r_id    (mem_r_id),
    .mem_r_data  (mem_r_data),
    .mem_r_last  (mem_r_last),
    .mem_r_err   (mem_r_err),
    .mem_aw_valid(mem_aw_valid),
    .mem_aw_ready(mem_aw_ready),
    .mem_aw_id   (mem_aw_id),
    .mem_aw_addr (mem_aw_addr),
    .mem_aw_len  (mem_aw_len),
    .mem_w_valid (mem_w_valid),
    .mem_w_ready (mem_w_ready),
    .mem_w_data  (mem_w_data),
    .mem_w_strb  (mem_w_strb),
    .mem_w_last  (mem_w_last),
    .mem_b_valid (mem_b_valid),
    .mem_b_ready (mem_b_ready),
    .mem_b_id    (mem_b_id),
    .mem_b_err   (mem_b_err),
    .haddr       (haddr),
    .htrans      (htrans),
    .hwrite      (hwrite),
    .hsize       (hsize),
    .hburst      (hburst),
    .hprot       (hprot),
    .hmastlock   (hmastlock),
    .hwdata      (hwdata),
    .hrdata      (hrdata),
    .hready      (hready),
    .hresp       (hresp),
    .r_push      (r_push),
    .r_room      (r_in_ready),
    .b_push      (b_push),
    .b_room      (b_in_ready)
);
