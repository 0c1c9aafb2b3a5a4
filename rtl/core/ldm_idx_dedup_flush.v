// UPDATE flush order: every valid slot read out once, in ascending slot number.
module ldm_idx_dedup_flush (
    input wire clk,
    input wire rst_n,

    input wire         start,
    input wire         halt,      // abort or stop, start no further row
    input wire         abort,
    input wire [255:0] way_valid,

    // TAG READ
    output reg [3:0] tag_rd,
    output reg [5:0] tag_set,

    // SLOT OPERATION REGISTER
    input  wire       so_valid,
    input  wire       so_free,
    output wire       emit,       // read-out of emit_slot this cycle
    output wire [7:0] emit_slot,
    output wire       emit_end,

    // SLOT FREES
    input wire sf_valid,
    input wire sf_ok,

    output wire finish,
    output reg  cut      // an abort left valid slots behind
);

  localparam integer NWAY = 4;
  localparam integer NSET = 64;
  localparam integer SETW = 6;
  localparam integer OUTW = 9;  // read-outs waiting for their free

  // STATES
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_FIND = 3'd1;
  localparam [2:0] F_READ = 3'd2;
  localparam [2:0] F_WAIT = 3'd3;
  localparam [2:0] F_EMIT = 3'd4;
  localparam [2:0] F_END = 3'd5;
  localparam [2:0] F_DRAIN = 3'd6;

  function [SETW-1:0] lowest64;
    input [NSET-1:0] bits;
    integer k;
    begin
      lowest64 = {SETW{1'b0}};
      for (k = NSET - 1; k >= 0; k = k - 1) begin
        if (bits[k]) lowest64 = k[SETW-1:0];
      end
    end
  endfunction

  function [1:0] lowest4;
    input [NWAY-1:0] bits;
    begin
      lowest4 = bits[0] ? 2'd0 : bits[1] ? 2'd1 : bits[2] ? 2'd2 : {bits[3], bits[3]};
    end
  endfunction

  // SETS WITH A VALID WAY
  wire [NSET-1:0] set_any;

  genvar set_index;
  generate
    for (set_index = 0; set_index < NSET; set_index = set_index + 1) begin : g_set_any
      assign set_any[set_index] = |way_valid[set_index*NWAY+:NWAY];
    end
  endgenerate

  reg [2:0] state;
  reg [SETW:0] cursor;
  reg [SETW-1:0] cur_set;
  reg [NWAY-1:0] cur_mask;
  reg [OUTW-1:0] owed;
  reg write_failed;

  // The search masks off the sets below the cursor and takes the lowest
  // remaining one, so empty sets cost no cycle.
  wire [NSET-1:0] find_mask = cursor[SETW] ? {NSET{1'b0}} :
      (set_any & ({NSET{1'b1}} << cursor[SETW-1:0]));
  wire find_any = |find_mask;
  wire [SETW-1:0] find_set = lowest64(find_mask);
  wire stop_rows = halt || write_failed;
  wire [1:0] cur_way = lowest4(cur_mask);
  wire last_way = (cur_mask & (cur_mask - 1'b1)) == {NWAY{1'b0}};

  assign emit      = (state == F_EMIT) && !stop_rows && so_free;
  assign emit_slot = {cur_set, cur_way};
  assign emit_end  = (state == F_END) && so_free;
  assign finish    = (state == F_DRAIN) && !so_valid && (owed == {OUTW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= F_IDLE;
      cursor       <= {(SETW + 1) {1'b0}};
      cur_set      <= {SETW{1'b0}};
      cur_mask     <= {NWAY{1'b0}};
      owed         <= {OUTW{1'b0}};
      write_failed <= 1'b0;
      cut          <= 1'b0;
      tag_rd       <= {NWAY{1'b0}};
      tag_set      <= {SETW{1'b0}};
    end else if (start) begin
      state        <= F_FIND;
      cursor       <= {(SETW + 1) {1'b0}};
      owed         <= {OUTW{1'b0}};
      write_failed <= 1'b0;
      cut          <= 1'b0;
      tag_rd       <= {NWAY{1'b0}};
    end else begin
      tag_rd <= {NWAY{1'b0}};
      owed   <= owed + {{(OUTW - 1) {1'b0}}, emit} - {{(OUTW - 1) {1'b0}}, sf_valid};
      if (sf_valid && !sf_ok) write_failed <= 1'b1;
      // The optimizer drops the rows it holds on an abort, so a row that comes
      // back unfreed after every slot was read out still cuts the job.
      if (sf_valid && !sf_ok && abort) cut <= 1'b1;
      case (state)
        F_FIND: begin
          if (!find_any) begin
            state <= F_END;
          end else if (stop_rows) begin
            cut   <= abort;
            state <= F_END;
          end else begin
            cur_set  <= find_set;
            cur_mask <= way_valid[find_set*NWAY+:NWAY];
            tag_rd   <= way_valid[find_set*NWAY+:NWAY];
            tag_set  <= find_set;
            state    <= F_READ;
          end
        end

        // Tags arrive two cycles after the read
        F_READ: state <= F_WAIT;
        F_WAIT: state <= F_EMIT;

        F_EMIT: begin
          if (stop_rows) begin
            cut   <= abort;
            state <= F_END;
          end else if (emit) begin
            cur_mask[cur_way] <= 1'b0;
            if (last_way) begin
              cursor <= {1'b0, cur_set} + 1'b1;
              state  <= F_FIND;
            end
          end
        end

        F_END:   if (emit_end) state <= F_DRAIN;
        F_DRAIN: if (finish) state <= F_IDLE;
        default: state <= F_IDLE;
      endcase
    end
  end

endmodule
