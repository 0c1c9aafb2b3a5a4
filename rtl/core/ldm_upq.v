// Upload queue: ring slots, room against the consumer index, producer index and its publication.
module ldm_upq #(
    parameter integer BUS_W = 32
) (
    input wire clk,
    input wire rst_n,

    // JOB CONTEXT
    // The upload ring is configured by registers, not by the descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire         job_go,
    input wire [  3:0] job_op,
    input wire [511:0] job_desc,
    input wire [511:0] job_tdesc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire         job_abort,
    input wire         job_stop,

    // CONFIGURATION
    input wire [31:0] cfg_upq_base,
    input wire [12:0] cfg_upq_slot,
    input wire [ 3:0] cfg_upq_log,
    input wire [15:0] cfg_upq_cons,
    input wire [31:0] cfg_upq_paddr,

    output reg [15:0] st_upq_prod,

    // PACKETIZER
    output reg         upq_grant_valid,
    input  wire        pkt_grant_ready,
    output reg  [31:0] upq_grant_addr,
    input  wire        pkt_commit_valid,
    output reg         upq_commit_ready,
    input  wire        pkt_commit_end,
    output reg         upq_full,

    // WRITE CLIENT, PRODUCER INDEX
    output reg              upq_req_valid,
    input  wire             upq_req_ready,
    output wire [     31:0] upq_req_addr,
    output wire [      8:0] upq_req_bytes,
    output wire [     23:0] upq_req_item,
    output wire             upq_req_more,
    output wire             upq_req_barrier,
    output reg              upq_dat_valid,
    input  wire             upq_dat_ready,
    output wire [BUS_W-1:0] upq_dat_data,
    output wire             upq_dat_last,
    input  wire             upq_ack_valid,
    input  wire             upq_ack_err,

    // REPORT
    output reg         upq_done,
    output reg  [15:0] upq_count,
    output wire        upq_busy
);

  `include "ldm_defs.vh"

  // STATES
  localparam [2:0] U_IDLE = 3'd0;
  localparam [2:0] U_BASE = 3'd1;  // slot address of the first packet
  localparam [2:0] U_RUN = 3'd2;
  localparam [2:0] U_PUBLISH = 3'd3;
  localparam [2:0] U_ACK = 3'd4;

  localparam integer MUL_STEPS = 15;  // slot index bits

  reg  [ 2:0] state;
  reg  [15:0] grant_next;  // packet number of the next grant
  reg  [14:0] slot_index;  // its slot in the ring
  reg  [14:0] mul_index;
  reg  [31:0] mul_step;
  reg  [31:0] mul_sum;
  reg  [ 3:0] mul_count;
  reg         halt;
  reg         req_done;
  reg         dat_done;

  wire        go = job_go && (job_op == LDM_OP_SELECT_PACK);
  wire        grant_fire = upq_grant_valid && pkt_grant_ready;
  wire        commit_fire = pkt_commit_valid && upq_commit_ready;
  wire        commit_packet = commit_fire && !pkt_commit_end;
  wire        commit_last = commit_fire && pkt_commit_end;
  wire        req_fire = upq_req_valid && upq_req_ready;
  wire        dat_fire = upq_dat_valid && upq_dat_ready;
  wire        halt_n = halt || job_abort || job_stop;
  wire [14:0] ring_mask = ~(15'h7FFF << cfg_upq_log);
  wire [31:0] slot_bytes = {19'd0, cfg_upq_slot};
  wire [31:0] ring_base = cfg_upq_base;

  // ROOM
  // Packet p may be written while (p - UPQ_CONS) mod 2^16 is below the slot count.
  wire [15:0] grant_next_n = grant_next + {15'd0, grant_fire};
  wire [15:0] prod_n = st_upq_prod + {15'd0, commit_packet};
  wire [15:0] grant_ahead = grant_next_n - cfg_upq_cons;
  wire [15:0] prod_ahead = prod_n - cfg_upq_cons;
  wire        room_n = ((grant_ahead >> cfg_upq_log) == 16'd0);
  wire        full_n = ((prod_ahead >> cfg_upq_log) != 16'd0);

  // SEQUENCE
  reg  [ 2:0] state_n;

  always @(*) begin
    state_n = state;
    case (state)
      U_IDLE: if (go) state_n = U_BASE;
      U_BASE: if (mul_count == 4'd0) state_n = U_RUN;
      U_RUN: if (commit_last) state_n = U_PUBLISH;
      U_PUBLISH: if ((req_done || req_fire) && (dat_done || dat_fire)) state_n = U_ACK;
      U_ACK: if (upq_ack_valid) state_n = U_IDLE;
      default: state_n = U_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= U_IDLE;
      st_upq_prod      <= 16'd0;
      grant_next       <= 16'd0;
      slot_index       <= 15'd0;
      mul_index        <= 15'd0;
      mul_step         <= 32'd0;
      mul_sum          <= 32'd0;
      mul_count        <= 4'd0;
      halt             <= 1'b0;
      upq_grant_valid  <= 1'b0;
      upq_grant_addr   <= 32'd0;
      upq_commit_ready <= 1'b0;
      upq_full         <= 1'b0;
      upq_req_valid    <= 1'b0;
      upq_dat_valid    <= 1'b0;
      req_done         <= 1'b0;
      dat_done         <= 1'b0;
    end else begin
      state    <= state_n;
      upq_full <= full_n;

      // FIRST SLOT ADDRESS
      // base + (UPQ_PROD mod 2^UPQ_COUNT) x UPQ_SLOT by shift and add, one index bit a cycle.
      if (go) begin
        grant_next <= st_upq_prod;
        slot_index <= st_upq_prod[14:0] & ring_mask;
        mul_index  <= st_upq_prod[14:0] & ring_mask;
        mul_step   <= slot_bytes;
        mul_sum    <= ring_base;
        mul_count  <= MUL_STEPS[3:0];
        halt       <= 1'b0;
        req_done   <= 1'b0;
        dat_done   <= 1'b0;
      end else begin
        if (state != U_IDLE) halt <= halt_n;
        if (state == U_BASE && mul_count != 4'd0) begin
          if (mul_index[0]) mul_sum <= mul_sum + mul_step;
          mul_index <= mul_index >> 1;
          mul_step  <= mul_step << 1;
          mul_count <= mul_count - 4'd1;
        end
      end

      // GRANTS
      // The running slot address wraps to the base after the last slot.
      if (state == U_BASE && state_n == U_RUN) upq_grant_addr <= mul_sum;
      if (grant_fire) begin
        grant_next <= grant_next_n;
        if (slot_index == ring_mask) begin
          slot_index     <= 15'd0;
          upq_grant_addr <= ring_base;
        end else begin
          slot_index     <= slot_index + 15'd1;
          upq_grant_addr <= upq_grant_addr + slot_bytes;
        end
      end
      upq_grant_valid  <= (state_n == U_RUN) && !halt_n && room_n;
      upq_commit_ready <= (state_n == U_RUN);

      // PRODUCER INDEX
      if (commit_packet) st_upq_prod <= prod_n;

      // PUBLICATION
      // The write waits while the job is stopped, because the write engine
      // drops a new request then. The command processor lowers the stop once
      // the other units have drained, so the index is still published.
      if (state == U_PUBLISH && !job_stop && !req_done && !upq_req_valid) upq_req_valid <= 1'b1;
      if (state == U_PUBLISH && !job_stop && !dat_done && !upq_dat_valid) upq_dat_valid <= 1'b1;
      if (req_fire) begin
        upq_req_valid <= 1'b0;
        req_done      <= 1'b1;
      end
      if (dat_fire) begin
        upq_dat_valid <= 1'b0;
        dat_done      <= 1'b1;
      end
    end
  end

  assign upq_req_addr    = cfg_upq_paddr;
  assign upq_req_bytes   = 9'd4;
  assign upq_req_item    = 24'd0;
  assign upq_req_more    = 1'b0;
  assign upq_req_barrier = 1'b1;
  assign upq_dat_data    = {{(BUS_W - 16) {1'b0}}, st_upq_prod};
  assign upq_dat_last    = 1'b1;

  // REPORT
  // A failed index write is reported by the write engine's capture of its
  // burst, so the acknowledgement's error flag is not read here.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upq_done  <= 1'b0;
      upq_count <= 16'd0;
    end else if (go) begin
      upq_done  <= 1'b0;
      upq_count <= 16'd0;
    end else begin
      upq_done <= (state == U_ACK) && upq_ack_valid;
      if (commit_packet) upq_count <= upq_count + 16'd1;
    end
  end

  wire unused_ack_err = &{1'b0, upq_ack_err};

  assign upq_busy = (state != U_IDLE) || upq_done;

endmodule
