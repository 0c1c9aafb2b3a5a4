// Simulation forms of the formal properties that the other checkers do not hold.

// The three checkers share this file, so its name matches none of them.
/* verilator lint_off DECLFILENAME */

module ldm_gather_mirror_chk #(
    parameter int NRC         = 9,
    parameter int BUS_BYTES   = 4,
    parameter int BURST_BOUND = 1024
) (
    input logic clk,
    input logic rst_n,

    input logic [    NRC-1:0] rd_req_valid,
    input logic [    NRC-1:0] rd_req_ready,
    input logic [ NRC*32-1:0] rd_req_addr,
    input logic [  NRC*9-1:0] rd_req_bytes,
    input logic               mem_ar_valid,
    input logic               mem_ar_ready,
    input logic [        2:0] mem_ar_id,
    input logic [        3:0] mem_ar_len,
    input logic [        2:0] mem_r_id,

    input logic                            issue_fire,
    input logic [                 NRC-1:0] issue_grant,
    input logic [32-$clog2(BUS_BYTES)-1:0] issue_word,
    input logic [                     3:0] issue_len,
    input logic                            issue_last,
    input logic [                     2:0] free_slot,
    input logic [                     7:0] slot_busy,
    input logic [                 NRC-1:0] lacking,
    input logic [                 NRC-1:0] slot_ok,
    input logic                            sched_fire,
    input logic [                 NRC-1:0] sched_grant,
    input logic [                     2:0] sched_slot,
    input logic [                     3:0] sched_beat,
    input logic                            sched_end,
    input logic                            beat_in,
    input logic                            op2_valid,
    input logic [ (NRC > 1 ? $clog2(NRC) : 1)-1:0] op2_client
);

  localparam int BOFF = $clog2(BUS_BYTES);
  localparam int WORDW = 32 - BOFF;
  localparam int NSLOT = 8;
  localparam int CLIW = (NRC > 1) ? $clog2(NRC) : 1;
  localparam int BOUND_WORDS = BURST_BOUND / BUS_BYTES;
  localparam int BOUNDW = $clog2(BOUND_WORDS);

  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  function automatic logic [CLIW-1:0] client_of(input logic [NRC-1:0] onehot);
    client_of = '0;
    for (int k = 0; k < NRC; k++) if (onehot[k]) client_of = client_of | CLIW'(k);
  endfunction

  // SLOT SHADOW
  logic [CLIW-1:0] slot_owner[NSLOT];
  logic [     4:0] slot_len  [NSLOT];
  logic [     4:0] slot_in   [NSLOT];
  logic [     4:0] slot_out  [NSLOT];
  int              slot_seq  [NSLOT];
  int              seq_take  [NRC];
  int              seq_done  [NRC];
  logic [CLIW-1:0] reader    [1:2];
  logic [     2:1] reading;
  wire  [CLIW-1:0] issue_client = client_of(issue_grant);
  wire  [CLIW-1:0] sched_client = client_of(sched_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NSLOT; s++) begin
        slot_owner[s] <= '0;
        slot_len[s]   <= '0;
        slot_in[s]    <= '0;
        slot_out[s]   <= '0;
        slot_seq[s]   <= 0;
      end
      for (int k = 0; k < NRC; k++) begin
        seq_take[k] <= 0;
        seq_done[k] <= 0;
      end
      reading <= '0;
      reader[1] <= '0;
      reader[2] <= '0;
    end else begin
      if (beat_in) slot_in[mem_r_id] <= slot_in[mem_r_id] + 5'd1;
      if (sched_fire) slot_out[sched_slot] <= slot_out[sched_slot] + 5'd1;
      if (sched_fire && sched_end) seq_done[sched_client] <= seq_done[sched_client] + 1;
      if (issue_fire) begin
        slot_owner[free_slot]  <= issue_client;
        slot_len[free_slot]    <= {1'b0, issue_len} + 5'd1;
        slot_in[free_slot]     <= '0;
        slot_out[free_slot]    <= '0;
        slot_seq[free_slot]    <= seq_take[issue_client];
        seq_take[issue_client] <= seq_take[issue_client] + 1;
      end
      reading   <= {reading[1], sched_fire};
      reader[1] <= sched_client;
      reader[2] <= reader[1];
    end
  end

  // ID LIFETIME
  id_reserved :
  assert property (@(posedge clk) disable iff (!checking)
      mem_ar_valid && mem_ar_ready |->
      slot_busy[mem_ar_id] && slot_len[mem_ar_id] == {1'b0, mem_ar_len} + 5'd1);

  // BEAT ACCOUNTING
  beat_to_busy_slot :
  assert property (@(posedge clk) disable iff (!checking)
      beat_in |-> slot_busy[mem_r_id] && slot_in[mem_r_id] < slot_len[mem_r_id]);

  read_owner :
  assert property (@(posedge clk) disable iff (!checking)
      sched_fire |-> slot_busy[sched_slot] && slot_owner[sched_slot] == sched_client);

  read_once_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      sched_fire |-> {1'b0, sched_beat} == slot_out[sched_slot] &&
      slot_out[sched_slot] < slot_in[sched_slot]);

  free_after_last :
  assert property (@(posedge clk) disable iff (!checking)
      sched_fire |-> sched_end == (slot_out[sched_slot] + 5'd1 == slot_len[sched_slot]));

  handed_to_reader :
  assert property (@(posedge clk) disable iff (!checking)
      op2_valid |-> reading[2] && op2_client == reader[2]);

  // SLOT RESERVATION
  take_free_slot :
  assert property (@(posedge clk) disable iff (!checking) issue_fire |-> !slot_busy[free_slot]);

  // BURST ORDER
  for (genvar c = 0; c < NRC; c++) begin : g_client
    logic [WORDW-1:0] starts  [$];
    logic [WORDW-1:0] ends    [$];
    logic [WORDW-1:0] cursor;
    logic             started;
    logic [WORDW-1:0] head;
    logic [WORDW-1:0] left;
    logic [WORDW-1:0] to_bound;
    logic [WORDW-1:0] expect_beats;
    wire  [     31:0] addr = rd_req_addr[32*c+:32];
    wire  [     31:0] last_byte = addr + 32'(rd_req_bytes[9*c+:9]) - 32'd1;
    wire              taken = issue_fire && issue_grant[c];

    always_comb begin
      head = started ? cursor : (starts.size() != 0 ? starts[0] : '0);
      left = (ends.size() != 0 ? ends[0] : '0) - head;
      to_bound = WORDW'(BOUND_WORDS) - WORDW'(head[BOUNDW-1:0]);
      expect_beats = (left < 16 && left <= to_bound) ? left : (to_bound < 16) ? to_bound : WORDW'(16);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        starts.delete();
        ends.delete();
        started <= 1'b0;
        cursor  <= '0;
      end else begin
        if (taken) begin
          started <= !issue_last;
          cursor  <= head + WORDW'(issue_len) + 1'b1;
          if (issue_last && starts.size() != 0) begin
            void'(starts.pop_front());
            void'(ends.pop_front());
          end
        end
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          starts.push_back(addr[31:BOFF]);
          ends.push_back(last_byte[31:BOFF] + 1'b1);
        end
      end
    end

    burst_covers_request :
    assert property (@(posedge clk) disable iff (!checking)
        taken |-> starts.size() != 0 && issue_word == head &&
        WORDW'(issue_len) + 1'b1 == expect_beats && issue_last == (expect_beats == left));

    slot_order :
    assert property (@(posedge clk) disable iff (!checking)
        sched_fire && sched_grant[c] |-> slot_seq[sched_slot] == seq_done[c]);

    lacking_may_take :
    assert property (@(posedge clk) disable iff (!checking) lacking[c] |-> slot_ok[c]);
  end

  // Per client, beats accepted and not yet handed over sit in its slots or
  // in the read pipeline.
  for (genvar c = 0; c < NRC; c++) begin : g_count
    int pending;
    int held;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pending <= 0;
      else
        pending <= pending + int'(beat_in && slot_owner[mem_r_id] == CLIW'(c)) -
            int'(op2_valid && op2_client == CLIW'(c));
    end

    always_comb begin
      held = int'(reading[1] && reader[1] == CLIW'(c)) + int'(op2_valid && op2_client == CLIW'(c));
      for (int s = 0; s < NSLOT; s++) begin
        if (slot_busy[s] && slot_owner[s] == CLIW'(c))
          held = held + int'(slot_in[s]) - int'(slot_out[s]);
      end
    end

    client_beats :
    assert property (@(posedge clk) disable iff (!checking) pending == held);
  end

endmodule

// Operation order of the accumulator.
module ldm_gacc_mirror_chk #(
    parameter int LANES = 2,
    parameter int LAT   = 7,
    parameter int GGW   = 6
) (
    input logic        clk,
    input logic        rst_n,
    input logic        so_valid,
    input logic        so_ready,
    input logic        so_kind,
    input logic [ 7:0] so_slot,
    input logic [15:0] so_row,
    input logic        so_flush,
    input logic        so_end,
    input logic        ro_valid,
    input logic        ro_ready,
    input logic [15:0] ro_row,
    input logic [ 7:0] ro_slot,
    input logic        ro_first,
    input logic        ro_last,
    input logic        ro_flush,
    input logic        ro_end,

    input logic [     LAT:1] x_valid,
    input logic [LANES+28:0] out_ctl,
    input logic [  GGW-1:0] cfg_groups_m1
);

  localparam int C_ROW = 0;
  localparam int C_SLOT = 16;
  localparam int C_GLAST = 25 + LANES;
  localparam int C_KIND = C_GLAST + 2;

  logic checking;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checking <= 1'b0;
    else checking <= 1'b1;
  end

  typedef struct packed {
    logic        kind;
    logic [7:0]  slot;
    logic [15:0] row;
    logic        flush;
  } op_t;

  op_t ops[$];
  op_t readouts[$];
  int  groups;

  wire out_done = x_valid[LAT] && out_ctl[C_GLAST] && out_ctl[C_KIND+:2] != 2'd2;
  wire ro_take = ro_valid && ro_ready && !ro_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops.delete();
      readouts.delete();
      groups <= 0;
    end else begin
      if (out_done && ops.size() != 0) void'(ops.pop_front());
      if (ro_take) begin
        groups <= ro_last ? 0 : groups + 1;
        if (ro_last && readouts.size() != 0) void'(readouts.pop_front());
      end
      if (so_valid && so_ready && !so_end) begin
        ops.push_back('{so_kind, so_slot, so_row, so_flush});
        if (so_kind) readouts.push_back('{so_kind, so_slot, so_row, so_flush});
      end
    end
  end

  leave_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      out_done |-> ops.size() != 0 && out_ctl[C_KIND] == ops[0].kind &&
      out_ctl[C_SLOT+:8] == ops[0].slot && out_ctl[C_ROW+:16] == ops[0].row);

  readout_in_order :
  assert property (@(posedge clk) disable iff (!checking)
      ro_take |-> readouts.size() != 0 && ro_slot == readouts[0].slot &&
      ro_row == readouts[0].row && ro_flush == readouts[0].flush && ro_first == (groups == 0));

  readout_length :
  assert property (@(posedge clk) disable iff (!checking)
      ro_take |-> ro_last == (groups == int'(cfg_groups_m1)));

endmodule

// Word-level interlock of one accumulator lane.
module ldm_gacc_lane_mirror_chk #(
    parameter int BANKW = 2,
    parameter int ADDRW = 10
) (
    input logic             clk,
    input logic             rst_n,
    input logic             read_s2,
    input logic [BANKW-1:0] bank_s2,
    input logic [ADDRW-1:0] addr_s2,
    input logic             valid_s3,
    input logic             readout_s3,
    input logic [BANKW-1:0] bank_s3,
    input logic [ADDRW-1:0] addr_s3,
    input logic             valid_s4,
    input logic             readout_s4,
    input logic [BANKW-1:0] bank_s4,
    input logic [ADDRW-1:0] addr_s4,
    input logic             valid_s5,
    input logic             readout_s5,
    input logic [BANKW-1:0] bank_s5,
    input logic [ADDRW-1:0] addr_s5,
    input logic             write_s6,
    input logic [BANKW-1:0] bank_s6,
    input logic [ADDRW-1:0] addr_s6
);

  read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_s2 |->
      !(valid_s3 && !readout_s3 && bank_s3 == bank_s2 && addr_s3 == addr_s2) &&
      !(valid_s4 && !readout_s4 && bank_s4 == bank_s2 && addr_s4 == addr_s2) &&
      !(valid_s5 && !readout_s5 && bank_s5 == bank_s2 && addr_s5 == addr_s2) &&
      !(write_s6 && bank_s6 == bank_s2 && addr_s6 == addr_s2));

endmodule

bind ldm_gather ldm_gather_mirror_chk #(
    .NRC        (NRC),
    .BUS_BYTES  (BUS_BYTES),
    .BURST_BOUND(BURST_BOUND)
) u_gather_mirror_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req_addr (rd_req_addr),
    .rd_req_bytes(rd_req_bytes),
    .mem_ar_valid(mem_ar_valid),
    .mem_ar_ready(mem_ar_ready),
    .mem_ar_id   (mem_ar_id),
    .mem_ar_len  (mem_ar_len),
    .mem_r_id    (mem_r_id),
    .issue_fire  (issue_fire),
    .issue_grant (issue_grant),
    .issue_word  (issue_word),
    .issue_len   (issue_len),
    .issue_last  (issue_last),
    .free_slot   (free_slot),
    .slot_busy   (slot_busy),
    .lacking     (lacking),
    .slot_ok     (slot_ok),
    .sched_fire  (sched_fire),
    .sched_grant (sched_grant),
    .sched_slot  (sched_slot),
    .sched_beat  (sched_beat),
    .sched_end   (sched_end),
    .beat_in     (beat_in),
    .op2_valid   (op2_valid),
    .op2_client  (op2_client)
);

bind ldm_gacc ldm_gacc_mirror_chk #(
    .LANES(LANES),
    .LAT  (LAT),
    .GGW  (GGW)
) u_gacc_mirror_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .so_valid     (so_valid),
    .so_ready     (so_ready),
    .so_kind      (so_kind),
    .so_slot      (so_slot),
    .so_row       (so_row),
    .so_flush     (so_flush),
    .so_end       (so_end),
    .ro_valid     (ro_valid),
    .ro_ready     (ro_ready),
    .ro_row       (ro_row),
    .ro_slot      (ro_slot),
    .ro_first     (ro_first),
    .ro_last      (ro_last),
    .ro_flush     (ro_flush),
    .ro_end       (ro_end),
    .x_valid      (x_valid),
    .out_ctl      (out_ctl),
    .cfg_groups_m1(cfg_groups_m1)
);

bind ldm_gacc_lane_i16 ldm_gacc_lane_mirror_chk #(
    .BANKW(BANKW),
    .ADDRW(ADDRW)
) u_lane_mirror_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_s2   (read_s2),
    .bank_s2   (bank_s2),
    .addr_s2   (addr_s2),
    .valid_s3  (valid_s3),
    .readout_s3(readout_s3),
    .bank_s3   (bank_s3),
    .addr_s3   (addr_s3),
    .valid_s4  (valid_s4),
    .readout_s4(readout_s4),
    .bank_s4   (bank_s4),
    .addr_s4   (addr_s4),
    .valid_s5  (valid_s5),
    .readout_s5(readout_s5),
    .bank_s5   (bank_s5),
    .addr_s5   (addr_s5),
    .write_s6  (write_s6),
    .bank_s6   (bank_s6),
    .addr_s6   (addr_s6)
);
