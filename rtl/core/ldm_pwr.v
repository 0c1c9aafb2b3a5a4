// Power controller with a clock gate per unit and the Q-channel handshake.
module ldm_pwr #(
    parameter integer NGATE = 14
) (
    input wire clk,
    input wire rst_n,

    // WAKE-UP AND BUSY
    input wire rg_sel,
    input wire regs_busy,
    input wire cmd_busy,
    input wire cmd_wake,
    input wire job_active,
    input wire job_live,
    input wire [3:0] live_op,
    input wire idx_busy,
    input wire pool_busy,
    input wire gather_busy,
    input wire wr_busy,
    input wire dfb_busy,
    input wire topk_busy,
    input wire pkt_busy,
    input wire upq_busy,
    input wire gacc_busy,
    input wire opt_busy,
    input wire dnl_busy,
    input wire bus_busy,
    input wire st_halted,
    input wire st_flush,
    input wire st_pending,
    input wire irq_pending,
    input wire slots_busy,

    // Q-CHANNEL
    input  wire qreq_n,
    output reg  qaccept_n,
    output reg  qdeny,
    output reg  qactive,
    output wire q_stopped,

    // GATED CLOCKS
    output wire             clk_regs,
    output wire             clk_cmd,
    output wire             clk_idx,
    output wire             clk_pool,
    output wire             clk_gather,
    output wire             clk_wr,
    output wire             clk_bus,
    output wire             clk_dfb,
    output wire             clk_topk,
    output wire             clk_pkt,
    output wire             clk_upq,
    output wire             clk_gacc,
    output wire             clk_opt,
    output wire             clk_dnl,
    output wire [NGATE-1:0] gate_en
);

  // GATE ORDER
  localparam integer G_REGS = 0;
  localparam integer G_CMD = 1;
  localparam integer G_IDX = 2;
  localparam integer G_POOL = 3;
  localparam integer G_GATHER = 4;
  localparam integer G_WR = 5;
  localparam integer G_BUS = 6;
  localparam integer G_DFB = 7;
  localparam integer G_TOPK = 8;
  localparam integer G_PKT = 9;
  localparam integer G_UPQ = 10;
  localparam integer G_GACC = 11;
  localparam integer G_OPT = 12;
  localparam integer G_DNL = 13;
  localparam integer NUNIT = 14;

  `include "ldm_defs.vh"

  // UNITS OF THE RUNNING JOB
  // live_op is the opcode of the job from its start to its completion, and
  // job_live is low while the next descriptor is fetched, so that the units of
  // the previous job stay closed until the new opcode is known.
  wire op_gather = (live_op == LDM_OP_GATHER);
  wire op_backward = (live_op == LDM_OP_BACKWARD);
  wire op_update = (live_op == LDM_OP_UPDATE);
  wire op_select = (live_op == LDM_OP_SELECT_PACK);
  wire op_merge = (live_op == LDM_OP_MERGE);

  wire use_lists = job_live && (op_gather || op_backward || op_update);
  wire use_pool = job_live && op_gather;
  wire use_train = job_live && (op_backward || op_update);
  wire use_select = job_live && op_select;
  wire use_merge = job_live && op_merge;

  // GATE ENABLES
  // A job unit's clock runs while its job runs, which covers job_go, every
  // incoming valid, the abort and stop and the end of the job, and then for as
  // long as the unit is busy. The bus adapter also runs whenever either engine
  // may drive the memory port. The read engine follows cmd_busy as well,
  // because a discarded read-ahead can leave a descriptor request waiting after
  // the job has ended.
  wire [NUNIT-1:0] enable;

  assign enable[G_REGS]   = rg_sel | regs_busy;
  assign enable[G_CMD]    = cmd_busy | cmd_wake;
  assign enable[G_IDX]    = idx_busy | use_lists;
  assign enable[G_POOL]   = pool_busy | use_pool;
  assign enable[G_GATHER] = gather_busy | job_active | cmd_busy;
  assign enable[G_WR]     = wr_busy | job_active;
  assign enable[G_BUS]    = bus_busy | gather_busy | wr_busy;
  assign enable[G_DFB]    = dfb_busy | use_select | use_merge;
  assign enable[G_TOPK]   = topk_busy | use_select;
  assign enable[G_PKT]    = pkt_busy | use_select;
  assign enable[G_UPQ]    = upq_busy | use_select;
  assign enable[G_GACC]   = gacc_busy | use_train;
  assign enable[G_OPT]    = opt_busy | use_train;
  assign enable[G_DNL]    = dnl_busy | use_merge;

  assign gate_en          = enable[NGATE-1:0];

  // CLOCK GATES
  wire [NUNIT-1:0] gclk;

  genvar g;
  generate
    for (g = 0; g < NUNIT; g = g + 1) begin : g_gate
      ldm_clk_gate u_gate (
          .clk    (clk),
          .en     (enable[g]),
          .test_en(1'b0),
          .gclk   (gclk[g])
      );
    end
  endgenerate

  assign clk_regs   = gclk[G_REGS];
  assign clk_cmd    = gclk[G_CMD];
  assign clk_idx    = gclk[G_IDX];
  assign clk_pool   = gclk[G_POOL];
  assign clk_gather = gclk[G_GATHER];
  assign clk_wr     = gclk[G_WR];
  assign clk_bus    = gclk[G_BUS];
  assign clk_dfb    = gclk[G_DFB];
  assign clk_topk   = gclk[G_TOPK];
  assign clk_pkt    = gclk[G_PKT];
  assign clk_upq    = gclk[G_UPQ];
  assign clk_gacc   = gclk[G_GACC];
  assign clk_opt    = gclk[G_OPT];
  assign clk_dnl    = gclk[G_DNL];

  // ENGINE BUSY
  // The gradient stream flush outlives a resume and is kept nowhere in memory,
  // so it holds the domain on until software ends it. The downlink decoder
  // counts on its own, so that a request is denied while any of its reads is
  // still in flight.
  wire busy = job_active | cmd_busy | st_pending | gather_busy | wr_busy | bus_busy |
      slots_busy | st_halted | st_flush | irq_pending | dnl_busy;

  // Q-CHANNEL
  localparam [1:0] Q_RUN = 2'd0;
  localparam [1:0] Q_STOPPED = 2'd1;
  localparam [1:0] Q_DENIED = 2'd2;

  wire qreq_n_sync;
  reg [1:0] q_state;

  ldm_sync #(
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (qreq_n),
      .q    (qreq_n_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_state   <= Q_RUN;
      qaccept_n <= 1'b1;
      qdeny     <= 1'b0;
    end else begin
      case (q_state)
        Q_RUN: begin
          if (!qreq_n_sync) begin
            if (busy) begin
              q_state <= Q_DENIED;
              qdeny   <= 1'b1;
            end else begin
              q_state   <= Q_STOPPED;
              qaccept_n <= 1'b0;
            end
          end
        end
        Q_STOPPED: begin
          if (qreq_n_sync) begin
            q_state   <= Q_RUN;
            qaccept_n <= 1'b1;
          end
        end
        Q_DENIED: begin
          if (qreq_n_sync) begin
            q_state <= Q_RUN;
            qdeny   <= 1'b0;
          end
        end
        default: begin
          q_state   <= Q_RUN;
          qaccept_n <= 1'b1;
          qdeny     <= 1'b0;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qactive <= 1'b0;
    end else begin
      qactive <= busy;
    end
  end

  assign q_stopped = (q_state == Q_STOPPED);

endmodule
