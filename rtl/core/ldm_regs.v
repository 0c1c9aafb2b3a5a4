// Register block with the configuration, status, interrupt and last-failure registers.
module ldm_regs #(
    parameter integer ELEM_FMT  = 0,
    parameter integer LANES     = 2,
    parameter integer BUS_BYTES = 4
) (
    input wire clk,
    input wire rst_n,

    // REGISTER PORT
    input  wire        rg_valid,
    input  wire        rg_write,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] rg_addr,   // word address, byte lanes come from the strobes
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] rg_wdata,
    input  wire [ 3:0] rg_wstrb,
    output reg         rg_done,
    output reg  [31:0] rg_rdata,
    output reg         rg_err,

    // CONFIGURATION
    output reg         cfg_enable,
    output wire [31:0] cfg_cmd_base,
    output reg  [ 3:0] cfg_cmd_log,
    output reg  [15:0] cfg_cmd_prod,
    output wire [31:0] cfg_tdesc_base,
    output reg         cfg_abort,
    output reg         cfg_resume,
    output reg         cfg_flush_end,
    output reg         cfg_doorbell,

    // UPLOAD RING
    output wire [31:0] cfg_upq_base,
    output wire [12:0] cfg_upq_slot,
    output wire [ 3:0] cfg_upq_log,
    output wire [15:0] cfg_upq_cons,
    output wire [31:0] cfg_upq_paddr,

    // ENGINE STATUS
    input wire        st_busy,
    input wire        st_halted,
    input wire        st_qstop,
    input wire        st_fence,
    input wire        st_slots,
    input wire        st_flush,
    input wire [ 3:0] st_op,
    input wire [15:0] st_cmd_cons,
    input wire [15:0] st_upq_prod,
    input wire [ 7:0] st_err_code,
    input wire [31:0] st_err_tag,
    input wire [31:0] st_err_addr,
    input wire [15:0] st_err_count,

    // INTERRUPTS
    input  wire irq_set_done,
    input  wire irq_set_error,
    output reg  irq_done,
    output reg  irq_error,
    output wire irq_pending,

    output wire regs_busy
);

  `include "ldm_defs.vh"
  `include "ldm_regs.vh"

  localparam integer WORD_AW = LDM_RA_W - 2;

  // REGISTER STATE
  reg [25:0] cmd_base;  // [31:6]
  reg [25:0] tdesc_base;  // [31:6]
  reg [28:0] upq_base;  // [31:3]
  reg [ 9:0] upq_slot;  // [12:3]
  reg [ 3:0] upq_log;
  reg [15:0] upq_cons;
  reg [29:0] upq_paddr;  // [31:2]
  reg [ 1:0] irq_status;
  reg [ 1:0] irq_enable;
  reg [ 3:0] err_op;
  reg [15:0] err_index;

  assign cfg_cmd_base   = {cmd_base, 6'd0};
  assign cfg_tdesc_base = {tdesc_base, 6'd0};
  assign cfg_upq_base   = {upq_base, 3'd0};
  assign cfg_upq_slot   = {upq_slot, 3'd0};
  assign cfg_upq_log    = upq_log;
  assign cfg_upq_cons   = upq_cons;
  assign cfg_upq_paddr  = {upq_paddr, 2'd0};

  // DECODE
  wire [WORD_AW-1:0] word = rg_addr[LDM_RA_W-1:2];

  function automatic is_reg;
    input [WORD_AW-1:0] w;
    input [LDM_RA_W-1:0] offset;
    begin
      is_reg = ({w, 2'b00} == offset);
    end
  endfunction

  wire sel_id = is_reg(word, LDM_REG_ID);
  wire sel_build = is_reg(word, LDM_REG_BUILD);
  wire sel_ctrl = is_reg(word, LDM_REG_CTRL);
  wire sel_status = is_reg(word, LDM_REG_STATUS);
  wire sel_irq_status = is_reg(word, LDM_REG_IRQ_STATUS);
  wire sel_irq_enable = is_reg(word, LDM_REG_IRQ_ENABLE);
  wire sel_cmd_base = is_reg(word, LDM_REG_CMD_BASE);
  wire sel_cmd_size = is_reg(word, LDM_REG_CMD_SIZE);
  wire sel_cmd_prod = is_reg(word, LDM_REG_CMD_PROD);
  wire sel_cmd_cons = is_reg(word, LDM_REG_CMD_CONS);
  wire sel_tdesc_base = is_reg(word, LDM_REG_TDESC_BASE);
  wire sel_upq_base = is_reg(word, LDM_REG_UPQ_BASE);
  wire sel_upq_slot = is_reg(word, LDM_REG_UPQ_SLOT);
  wire sel_upq_count = is_reg(word, LDM_REG_UPQ_COUNT);
  wire sel_upq_prod = is_reg(word, LDM_REG_UPQ_PROD);
  wire sel_upq_cons = is_reg(word, LDM_REG_UPQ_CONS);
  wire sel_upq_paddr = is_reg(word, LDM_REG_UPQ_PADDR);
  wire sel_err_code = is_reg(word, LDM_REG_ERR_CODE);
  wire sel_err_tag = is_reg(word, LDM_REG_ERR_TAG);
  wire sel_err_addr = is_reg(word, LDM_REG_ERR_ADDR);
  wire sel_err_count = is_reg(word, LDM_REG_ERR_COUNT);

  wire sel_read_only = sel_id | sel_build | sel_status | sel_cmd_cons | sel_upq_prod |
      sel_err_code | sel_err_tag | sel_err_addr | sel_err_count;
  wire sel_config = sel_cmd_base | sel_cmd_size | sel_tdesc_base | sel_upq_base |
      sel_upq_slot | sel_upq_count | sel_upq_paddr;
  wire sel_free = sel_ctrl | sel_irq_status | sel_irq_enable | sel_cmd_prod | sel_upq_cons;
  wire sel_defined = sel_read_only | sel_config | sel_free;

  // ACCESS RULES
  wire config_open = !st_busy && (!cfg_enable || st_halted);
  wire refused = !sel_defined || (rg_write && sel_read_only) ||
      (rg_write && sel_config && !config_open);
  wire wr = rg_valid && rg_write && !refused;

  // READ DATA
  // STATUS.FLUSH serves the LB gradient stream, and the command processor
  // keeps it low in LQ.
  wire [31:0] build_word = {8'd0, LDM_VERSION, BUS_BYTES[7:0], LANES[3:0], 3'd0, ELEM_FMT[0]};
  wire [31:0] status_word = {
    20'd0, st_op, 2'd0, st_flush, st_slots, st_fence, st_qstop, st_halted, st_busy
  };

  reg [31:0] read_word;
  always @(*) begin
    read_word = 32'd0;
    case (1'b1)
      sel_id:         read_word = LDM_ID_VALUE;
      sel_build:      read_word = build_word;
      sel_ctrl:       read_word = {31'd0, cfg_enable};
      sel_status:     read_word = status_word;
      sel_irq_status: read_word = {30'd0, irq_status};
      sel_irq_enable: read_word = {30'd0, irq_enable};
      sel_cmd_base:   read_word = cfg_cmd_base;
      sel_cmd_size:   read_word = {28'd0, cfg_cmd_log};
      sel_cmd_prod:   read_word = {16'd0, cfg_cmd_prod};
      sel_cmd_cons:   read_word = {16'd0, st_cmd_cons};
      sel_tdesc_base: read_word = cfg_tdesc_base;
      sel_upq_base:   read_word = {upq_base, 3'd0};
      sel_upq_slot:   read_word = {19'd0, upq_slot, 3'd0};
      sel_upq_count:  read_word = {28'd0, upq_log};
      sel_upq_prod:   read_word = {16'd0, st_upq_prod};
      sel_upq_cons:   read_word = {16'd0, upq_cons};
      sel_upq_paddr:  read_word = {upq_paddr, 2'd0};
      sel_err_code:   read_word = {err_index, 4'd0, err_op, st_err_code};
      sel_err_tag:    read_word = st_err_tag;
      sel_err_addr:   read_word = st_err_addr;
      sel_err_count:  read_word = {16'd0, st_err_count};
      default:        read_word = 32'd0;
    endcase
  end

  // BYTE STROBES
  wire [31:0] bmask = {{8{rg_wstrb[3]}}, {8{rg_wstrb[2]}}, {8{rg_wstrb[1]}}, {8{rg_wstrb[0]}}};

  wire [31:0] merged = (read_word & ~bmask) | (rg_wdata & bmask);
  wire [ 1:0] w1c_bits = rg_wdata[1:0] & bmask[1:0];

  // CONFIGURATION REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable   <= 1'b0;
      cmd_base     <= 26'd0;
      cfg_cmd_log  <= 4'd0;
      cfg_cmd_prod <= 16'd0;
      tdesc_base   <= 26'd0;
      upq_base     <= 29'd0;
      upq_slot     <= 10'd0;
      upq_log      <= 4'd0;
      upq_cons     <= 16'd0;
      upq_paddr    <= 30'd0;
      irq_enable   <= 2'd0;
    end else if (wr) begin
      if (sel_ctrl && rg_wstrb[0]) cfg_enable <= rg_wdata[LDM_CTRL_ENABLE];
      if (sel_cmd_base) cmd_base <= merged[31:6];
      if (sel_cmd_size) cfg_cmd_log <= merged[3:0];
      if (sel_cmd_prod) cfg_cmd_prod <= merged[15:0];
      if (sel_tdesc_base) tdesc_base <= merged[31:6];
      if (sel_upq_base) upq_base <= merged[31:3];
      if (sel_upq_slot) upq_slot <= merged[12:3];
      if (sel_upq_count) upq_log <= merged[3:0];
      if (sel_upq_cons) upq_cons <= merged[15:0];
      if (sel_upq_paddr) upq_paddr <= merged[31:2];
      if (sel_irq_enable) irq_enable <= merged[1:0];
    end
  end

  // COMMAND PULSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_abort     <= 1'b0;
      cfg_resume    <= 1'b0;
      cfg_flush_end <= 1'b0;
      cfg_doorbell  <= 1'b0;
    end else begin
      cfg_abort     <= wr && sel_ctrl && rg_wstrb[0] && rg_wdata[LDM_CTRL_ABORT];
      cfg_resume    <= wr && sel_ctrl && rg_wstrb[0] && rg_wdata[LDM_CTRL_RESUME];
      cfg_flush_end <= wr && sel_ctrl && rg_wstrb[0] && rg_wdata[LDM_CTRL_FLUSH_END];
      cfg_doorbell  <= wr && sel_cmd_prod;
    end
  end

  // INTERRUPT STATUS
  // A set from the engine wins over a clear in the same cycle.
  wire [1:0] irq_clear = (wr && sel_irq_status) ? w1c_bits : 2'b00;
  wire [1:0] irq_set = {irq_set_error, irq_set_done};
  wire [1:0] irq_status_next = (irq_status & ~irq_clear) | irq_set;
  wire [1:0] irq_enable_next = (wr && sel_irq_enable) ? merged[1:0] : irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= 2'b00;
      irq_done   <= 1'b0;
      irq_error  <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_done   <= irq_status_next[LDM_IRQ_DONE] & irq_enable_next[LDM_IRQ_DONE];
      irq_error  <= irq_status_next[LDM_IRQ_ERROR] & irq_enable_next[LDM_IRQ_ERROR];
    end
  end

  assign irq_pending = irq_done | irq_error;

  // FAILED JOB IDENTITY
  // The command processor shows the failed job's opcode and ring index in the
  // cycle it raises irq_set_error. The code, tag, address and count stay in
  // its own flops.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_op    <= 4'd0;
      err_index <= 16'd0;
    end else if (irq_set_error) begin
      err_op    <= st_op;
      err_index <= st_cmd_cons;
    end
  end

  // RESPONSE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_done  <= 1'b0;
      rg_rdata <= 32'd0;
      rg_err   <= 1'b0;
    end else begin
      rg_done <= rg_valid;
      rg_err  <= rg_valid && refused;
      if (rg_valid) begin
        rg_rdata <= (rg_write || refused) ? 32'd0 : read_word;
      end
    end
  end

  // The block needs its clock for one cycle after each access and whenever
  // the engine sets an interrupt bit.
  assign regs_busy = rg_done | cfg_abort | cfg_resume | cfg_flush_end | cfg_doorbell | irq_set_done |
      irq_set_error;

endmodule
