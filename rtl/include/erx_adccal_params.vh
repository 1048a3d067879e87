// Widths, formats and codes of the ADC calibration block.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// SAMPLES AND ROUNDS
localparam integer ERX_ADCCAL_X_W          = 7;    // ADC sample
localparam integer ERX_ADCCAL_DIFF_W       = 8;    // x - o
localparam integer ERX_ADCCAL_O_W          = 7;    // offset estimate o, LSB
localparam integer ERX_ADCCAL_K_W          = 4;
localparam integer ERX_ADCCAL_K_MIN        = 8;
localparam integer ERX_ADCCAL_K_MAX        = 15;
localparam integer ERX_ADCCAL_EST_FRAC     = 8;    // e_o and e_g in 2^-8 LSB
localparam integer ERX_ADCCAL_SKEW_SCALE   = 4;    // e_s = 16 (N(i-1) - N(i)) / 2^(K - 8)
localparam integer ERX_ADCCAL_ROUND_GAP    = 16;   // first words of two rounds, 2^K + 16 apart
localparam integer ERX_ADCCAL_EST_LAT      = 8;    // estimate of slice j written at s + 2^K + 8 + j
localparam integer ERX_ADCCAL_MAG_W        = 6;    // LOS_MAG
localparam integer ERX_ADCCAL_LOS_MIN_W    = 8;

// ESTIMATES
localparam integer ERX_ADCCAL_EO_W         = 15;
localparam integer ERX_ADCCAL_EG_W         = 16;
localparam integer ERX_ADCCAL_ES_W         = 14;

// LOOP
localparam integer ERX_ADCCAL_KINDS        = 3;
localparam [1:0]   ERX_ADCCAL_KIND_OFFSET  = 2'd0;
localparam [1:0]   ERX_ADCCAL_KIND_GAIN    = 2'd1;
localparam [1:0]   ERX_ADCCAL_KIND_SKEW    = 2'd2;
localparam integer ERX_ADCCAL_KIND_W       = 2;
localparam integer ERX_ADCCAL_ACC_W        = 16;
localparam integer ERX_ADCCAL_CODE_W       = 6;    // trim code, acc[15:10]
localparam integer ERX_ADCCAL_ACC_FRAC     = 10;
localparam integer ERX_ADCCAL_SHIFT_W      = 5;
localparam integer ERX_ADCCAL_STEP_PRE     = 8;    // v = e * 2^8
localparam integer ERX_ADCCAL_V_W          = 24;
localparam integer ERX_ADCCAL_STEP_W       = 25;   // rounded step, never saturates
localparam integer ERX_ADCCAL_SETTLE_W     = 16;
localparam integer ERX_ADCCAL_STALL_W      = 20;
localparam integer ERX_ADCCAL_CONV_STEP_W  = 6;
localparam integer ERX_ADCCAL_CONV_COUNT_W = 8;

// SLICE RAM WORD
localparam integer ERX_ADCCAL_EST_WORD_W   = 45;
localparam integer ERX_ADCCAL_EO_LSB       = 0;
localparam integer ERX_ADCCAL_EG_LSB       = 15;
localparam integer ERX_ADCCAL_ES_LSB       = 31;
localparam integer ERX_ADCCAL_STATE_WORD_W = 54;
localparam integer ERX_ADCCAL_ACC_LSB      = 0;    // kind k at 16k
localparam integer ERX_ADCCAL_PENDING_LSB  = 48;
localparam integer ERX_ADCCAL_FREEZE_LSB   = 51;
localparam integer ERX_ADCCAL_WORD_W       = ERX_ADCCAL_EST_WORD_W + ERX_ADCCAL_STATE_WORD_W;
localparam integer ERX_ADCCAL_MACRO_W      = 64;   // fakeregfile_128x64

// LOOP PHASES
localparam integer ERX_ADCCAL_PHASE_W      = 3;
localparam [2:0]   ERX_ADCCAL_PH_IDLE      = 3'd0;
localparam [2:0]   ERX_ADCCAL_PH_CLEAR     = 3'd1;
localparam [2:0]   ERX_ADCCAL_PH_INIT      = 3'd2;
localparam [2:0]   ERX_ADCCAL_PH_SETTLE    = 3'd3;
localparam [2:0]   ERX_ADCCAL_PH_SWEEP     = 3'd4;
localparam [2:0]   ERX_ADCCAL_PH_MEASURE   = 3'd5;
localparam [2:0]   ERX_ADCCAL_PH_APPLY     = 3'd6;
localparam [2:0]   ERX_ADCCAL_PH_WRITE     = 3'd7;

// SOFTWARE SLICE REQUESTS
localparam integer ERX_ADCCAL_OP_W         = 2;
localparam [1:0]   ERX_ADCCAL_OP_READ      = 2'd0;
localparam [1:0]   ERX_ADCCAL_OP_TRIM      = 2'd1;
localparam [1:0]   ERX_ADCCAL_OP_FREEZE    = 2'd2;

// COUNTERS
localparam integer ERX_ADCCAL_CNT_W        = 16;
localparam integer ERX_ADCCAL_SWEEP_CNT_W  = 32;
/* verilator lint_on UNUSEDPARAM */
