// Four-state testbench of the binary32 units: a result of known operands is known.
module tb_fp32_x;

  localparam integer OPERATIONS = 4000;
  localparam integer CLASS_VALUES = 16;

  // Signed zeros, subnormals, normals, infinities and NaNs
  localparam [32*CLASS_VALUES-1:0] CLASSES = {
    32'h0000_0000,
    32'h8000_0000,
    32'h0000_0001,
    32'h807F_FFFF,
    32'h0080_0000,
    32'h7F7F_FFFF,
    32'hFF7F_FFFF,
    32'h7F80_0000,
    32'hFF80_0000,
    32'h7FC0_0000,
    32'h7F80_0001,
    32'hFFC0_1234,
    32'h3F80_0000,
    32'hBF80_0000,
    32'h3F80_8000,
    32'h4B7F_FFFF
  };

  reg            clk;
  reg            rst_n;
  reg            in_valid;
  reg     [31:0] in_a;
  reg     [31:0] in_b;
  reg            in_sub;
  wire           add_valid;
  wire    [31:0] add_result;
  wire           mul_valid;
  wire    [31:0] mul_result;
  wire           round_valid;
  wire    [15:0] round_value;

  integer        results;
  integer        errors;
  integer        operation;

  ldm_fp32_add u_add (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a),
      .in_b      (in_b),
      .in_sub    (in_sub),
      .out_valid (add_valid),
      .out_result(add_result)
  );

  ldm_fp32_mul u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_a      (in_a),
      .in_b      (in_b),
      .out_valid (mul_valid),
      .out_result(mul_result)
  );

  ldm_bf16_round u_round (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_value (in_a),
      .out_valid(round_valid),
      .out_value(round_value)
  );

  // CLOCK
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // OPERANDS
  // A class value or random bits, chosen per operand
  function [31:0] operand;
    input integer choice;
    input [31:0] bits;
    begin
      if (choice % 3 == 0) operand = CLASSES[32*((choice/3)%CLASS_VALUES)+:32];
      else operand = bits;
    end
  endfunction

  // RESULT CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      if (add_valid) begin
        results = results + 1;
        if ($isunknown(add_result)) begin
          errors = errors + 1;
          $display("FAIL fp32_x: add result %h is not known", add_result);
        end
      end
      if (mul_valid) begin
        results = results + 1;
        if ($isunknown(mul_result)) begin
          errors = errors + 1;
          $display("FAIL fp32_x: mul result %h is not known", mul_result);
        end
      end
      if (round_valid) begin
        results = results + 1;
        if ($isunknown(round_value)) begin
          errors = errors + 1;
          $display("FAIL fp32_x: bf16 result %h is not known", round_value);
        end
      end
      if ($isunknown({add_valid, mul_valid, round_valid})) begin
        errors = errors + 1;
        $display("FAIL fp32_x: a valid output is not known");
      end
    end
  end

  // SEQUENCE
  // The operands stay unknown until reset ends, so only the valids and the
  // results behind them must be known. Idle cycles keep unknown operands on
  // the inputs to show that they do not reach a result.
  initial begin
    results  = 0;
    errors   = 0;
    rst_n    = 1'b0;
    in_valid = 1'b0;
    in_a     = 32'bx;
    in_b     = 32'bx;
    in_sub   = 1'bx;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    for (operation = 0; operation < OPERATIONS; operation = operation + 1) begin
      @(posedge clk);
      #1;
      if ($urandom % 4 == 0) begin
        in_valid = 1'b0;
        in_a     = 32'bx;
        in_b     = 32'bx;
        in_sub   = 1'bx;
      end else begin
        in_valid = 1'b1;
        in_a     = operand($urandom % 300, $urandom);
        in_b     = operand($urandom % 300, $urandom);
        in_sub   = $urandom % 2;
      end
    end
    @(posedge clk);
    #1 in_valid = 1'b0;
    repeat (8) @(posedge clk);
    if (errors == 0 && results > 0) begin
      $display("PASS fp32_x: %0d results known", results);
    end else begin
      $display("FAIL fp32_x: %0d of %0d results not known", errors, results);
      $error("unknown results");
    end
    $finish;
  end

endmodule
