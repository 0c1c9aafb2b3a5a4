// Binary32 and bfloat16 unit latencies and constants

// LATENCIES, IN_VALID TO OUT_VALID IN CYCLES
localparam integer LDM_FP32_ADD_LAT = 3;  // align, add and count, normalize and round
localparam integer LDM_FP32_MUL_LAT = 5;  // two 16 x 16 stages, adder level, normalize, round
localparam integer LDM_BF16_ROUND_LAT = 1;  // registered, so a rounded element always leaves a flop

// ENCODINGS
localparam [31:0] LDM_FP32_QNAN = 32'h7FC0_0000;  // every NaN that an operation produces
localparam [15:0] LDM_BF16_QNAN = 16'h7FC0;
localparam integer LDM_FP32_EXP_W = 8;
localparam integer LDM_FP32_FRAC_W = 23;
localparam integer LDM_FP32_SIG_W = 24;  // fraction with the hidden bit
localparam [7:0] LDM_FP32_BIAS = 8'd127;

// LB POOLING LANE
// An element is written to its bag buffer this many cycles after in_en, and
// two elements of one address must be at least LDM_FP32_ADD_LAT cycles apart.
localparam integer LDM_POOL_BF16_LAT = 1 + LDM_FP32_MUL_LAT + LDM_FP32_ADD_LAT;

// LB OPTIMIZER
// The lane and the parameter pipeline count from in_valid, the sum of squares
// from the row's last beat. A lane takes an element and the parameter pipeline
// a row in every cycle. The sum of squares takes a beat in every cycle, and a
// row must have two beats or more.
localparam integer LDM_OPT_LANE_BF16_LAT = LDM_FP32_MUL_LAT + LDM_FP32_ADD_LAT + LDM_BF16_ROUND_LAT;
localparam integer LDM_OPT_SUMSQ_F32_LAT = 3 + LDM_FP32_MUL_LAT + 5 * LDM_FP32_ADD_LAT;
localparam integer LDM_OPT_RSQRT_F32_LAT = 10;  // classify, table and Newton step, pack
localparam integer LDM_OPT_PARAM_F32_LAT = 2 + 2 * LDM_FP32_MUL_LAT + 2 * LDM_FP32_ADD_LAT +
    LDM_OPT_RSQRT_F32_LAT;
