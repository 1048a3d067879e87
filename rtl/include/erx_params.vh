// Shared widths, formats and codes of the lane.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// SAMPLES AND FFE
localparam integer ERX_X_W        = 7;     // ADC sample
localparam integer ERX_TAPS       = 16;
localparam integer ERX_TAP_W      = 10;    // FFE coefficient, unity = 128
localparam integer ERX_PROD_W     = 17;    // 7 x 10 product
localparam integer ERX_ACC_W      = 21;    // full-precision tap sum
localparam integer ERX_FFE_SHIFT  = 7;
localparam integer ERX_Y_W        = 9;     // FFE output
localparam integer ERX_Y_MIN      = -256;
localparam integer ERX_Y_MAX      = 255;
localparam integer ERX_MCUR_MIN   = 2;
localparam integer ERX_MCUR_MAX   = 5;
localparam integer ERX_MCUR_W     = 3;

// SLICER AND DETECTOR LEVELS
localparam integer ERX_LVL_W      = 9;     // thresholds and levels, y units
localparam integer ERX_ALPHA_W    = 6;     // units of 1/64
localparam integer ERX_ALPHA_MAX  = 48;
localparam integer ERX_ALPHA_SH   = 6;
localparam integer ERX_AL_W       = 9;     // round(alpha * L / 64)
localparam integer ERX_U_W        = 10;    // slicer input u
localparam integer ERX_E_W        = 10;    // FFE target t(p, c)
localparam integer ERX_FINE_W     = 2;     // fraction bits of L4, E4 and e4
localparam integer ERX_AL4_W      = 11;    // (alpha * L4 + 32) >>> 6
localparam integer ERX_LVL4_W     = 11;    // L4 = acc(L) >>> 5, 1/4 y units
localparam integer ERX_LVL4_DROP  = 5;     // accumulator bits below L4
localparam integer ERX_E4_W       = 12;    // E4(p, c) = L4_c + AL4_p
localparam integer ERX_ERR4_W     = 13;    // e4 = 4 y - E4
localparam integer ERX_ERR4_SQ_W  = 24;    // e4^2
localparam integer ERX_D_W        = 2;     // symbol index 0..3
localparam integer ERX_TU_W       = 6;     // target unit U
localparam integer ERX_TU_MAX     = 40;

// MLSE
localparam integer ERX_BM_W       = 6;
localparam integer ERX_BM_MAX     = 63;
localparam integer ERX_BM_SHIFT   = 10;    // B, on e4 in 1/4 y units
localparam integer ERX_BM_MAG_W   = 8;     // |e4| < 256 below the limit
localparam integer ERX_PM_W       = 8;     // modulo path metric
localparam integer ERX_LEAD       = 12;
localparam integer ERX_STATES     = 4;

// CDR
localparam integer ERX_PD_W       = 20;    // PD sum, never clips
localparam integer ERX_Z_W        = 27;    // loop input with pin term
localparam integer ERX_TRANS_W    = 8;
localparam integer ERX_PIN_W      = 11;
localparam integer ERX_PIN_LIMIT  = 16;    // bound of the pin term per transition
localparam integer ERX_PIN_SLEW_W = 7;     // applied target steps once per 128 cycles
localparam integer ERX_KP_W       = 4;
localparam integer ERX_INT_W      = 22;
localparam integer ERX_INT_MAX    = 1835008;  // 7 codes per cycle
localparam integer ERX_INT_SHIFT  = 8;        // G
localparam integer ERX_PHI_W      = 17;
localparam integer ERX_PHI_FRAC   = 10;
localparam integer ERX_CODE_W     = 7;
localparam integer ERX_STEP_MAX   = 8192;     // 8 codes
localparam integer ERX_INC_W      = 28;

// COEFFICIENT BANK
localparam integer ERX_NCOEF      = 24;
localparam integer ERX_COEF_ACC_W = 16;
localparam integer ERX_K_TAP0     = 0;
localparam integer ERX_K_THR0     = 16;
localparam integer ERX_K_ALPHA    = 19;
localparam integer ERX_K_LVL0     = 20;
localparam integer ERX_TAP_FRAC   = 6;
localparam integer ERX_LVL_FRAC   = 7;
localparam integer ERX_ALPHA_FRAC = 10;
localparam integer ERX_BANK_W     = ERX_NCOEF * ERX_COEF_ACC_W;
localparam integer ERX_MU_W       = 3;
localparam integer ERX_DEC_W      = 2;     // D = 8 << v
localparam integer ERX_OFF_W      = 6;
localparam integer ERX_UPDATE_LAT = 28;    // block b writes the bank at edge b + 28
localparam integer ERX_DISCARD    = 27;    // updates discarded after a LOAD
localparam integer ERX_VOTE_W     = 15;    // vote delay counter V
localparam integer ERX_VOTE_DELAY = 16384;  // tracking edges before the votes apply

// AGC
localparam integer ERX_AGC_W      = 16;
localparam integer ERX_VGA_W      = 6;
localparam integer ERX_MAG_W      = 6;
localparam integer ERX_AGC_FRAME  = 128;   // samples per AGC comparison

// SEQUENCER
localparam integer ERX_STATE_W        = 3;
localparam [2:0]   ERX_ST_IDLE        = 3'd0;
localparam [2:0]   ERX_ST_SIGNAL      = 3'd1;
localparam [2:0]   ERX_ST_AGC         = 3'd2;
localparam [2:0]   ERX_ST_CDR_COARSE  = 3'd3;
localparam [2:0]   ERX_ST_FFE_SLICER  = 3'd4;
localparam [2:0]   ERX_ST_MLSE        = 3'd5;
localparam [2:0]   ERX_ST_TRACK       = 3'd6;
localparam [2:0]   ERX_ST_LOS_HOLD    = 3'd7;
localparam integer ERX_TIMEOUT_W      = 16;
localparam integer ERX_TIMEOUT_UNIT   = 6;     // 64 cycles
localparam integer ERX_WIN_BASE       = 6;     // window = 2^(LOCK_WIN + 6)
localparam integer ERX_AGC_SETTLE     = 32;
localparam integer ERX_PV_SHIFT       = 4;
localparam integer ERX_NET_MAX        = 49152; // runaway bound of the net step, 48 codes
localparam integer ERX_ACQ_WIN_BASE   = 8;     // measure window = 2^(ACQ_WIN + 8)
localparam integer ERX_ACQ_STEP_BASE  = 6;     // pull-in and confirm = 2^(v + 6)
localparam integer ERX_ACQ_LOAD_BASE  = 25;    // load shift = 25 - ACQ_WIN - 8
localparam integer ERX_SLIP_A_W       = 16;    // smoothed error count
localparam integer ERX_SLIP_Z_W       = 28;    // smoothed detector sum
localparam integer ERX_ACQ_STEP_W     = 2;     // Measure, Centre, Pull in, Confirm
localparam integer ERX_SLEW_W         = 3;     // slew of the Centre step, 0 to 4 codes

// MONITOR
localparam integer ERX_PRBS_CNT_W = 48;
localparam integer ERX_PRBS_WIN   = 16;
localparam integer ERX_EVT_CNT_W  = 32;
localparam integer ERX_HIST_BINS  = 512;
localparam integer ERX_HIST_W     = 16;
localparam integer ERX_HIST_WORDS = 128;
localparam integer ERX_HIST_RAM_W = 64;
localparam integer ERX_SNR_W      = 12;
localparam integer ERX_SNR_SUM_W  = 28;    // sum e4^2 or E4^2 of one block
localparam integer ERX_SNR_MUL    = 193;

// LATENCIES, IN CYCLES AFTER THE CAPTURE OF BLOCK B
localparam integer ERX_LAT_Y      = 5;
localparam integer ERX_LAT_BM     = 6;
localparam integer ERX_LAT_SLICER = 7;
localparam integer ERX_LAT_PD     = 8;
localparam integer ERX_LAT_LOOP   = 9;
localparam integer ERX_LAT_AGC    = 8;
localparam integer ERX_LAT_BITS   = 25;
localparam integer ERX_LAT_ERR    = 26;
localparam integer ERX_LAT_SUM    = 27;
/* verilator lint_on UNUSEDPARAM */
