// Register offsets, fields and reset values of the APB register file.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// OFFSETS
localparam [11:0] ERX_REG_ID           = 12'h000;
localparam [11:0] ERX_REG_PARAM        = 12'h004;
localparam [11:0] ERX_REG_CTRL         = 12'h008;
localparam [11:0] ERX_REG_CMD          = 12'h00C;
localparam [11:0] ERX_REG_STATUS       = 12'h010;
localparam [11:0] ERX_REG_IRQ_RAW      = 12'h014;
localparam [11:0] ERX_REG_IRQ_ENABLE   = 12'h018;
localparam [11:0] ERX_REG_IRQ_STATUS   = 12'h01C;
localparam [11:0] ERX_REG_CFG_FFE      = 12'h020;
localparam [11:0] ERX_REG_CFG_CDR      = 12'h024;
localparam [11:0] ERX_REG_CFG_PIN      = 12'h028;
localparam [11:0] ERX_REG_CFG_MU       = 12'h02C;
localparam [11:0] ERX_REG_CFG_AGC      = 12'h030;
localparam [11:0] ERX_REG_CFG_LOS      = 12'h034;
localparam [11:0] ERX_REG_CFG_LOCK     = 12'h038;
localparam [11:0] ERX_REG_ERR_MAX      = 12'h03C;
localparam [11:0] ERX_REG_PV_MAX       = 12'h040;
localparam [11:0] ERX_REG_CFG_ACQ      = 12'h044;
localparam [11:0] ERX_REG_TIMEOUT0     = 12'h048;
localparam [11:0] ERX_REG_TIMEOUT1     = 12'h04C;
localparam [11:0] ERX_REG_TIMEOUT2     = 12'h050;
localparam [11:0] ERX_REG_RETRY_LIMIT  = 12'h054;
localparam [11:0] ERX_REG_MANUAL       = 12'h058;
localparam [11:0] ERX_REG_FREEZE       = 12'h05C;
localparam [11:0] ERX_REG_CFG_MON      = 12'h060;
localparam [11:0] ERX_REG_HIST_CTRL    = 12'h064;
localparam [11:0] ERX_REG_HIST_LEN     = 12'h068;
localparam [11:0] ERX_REG_HIST_ADDR    = 12'h06C;
localparam [11:0] ERX_REG_HIST_DATA    = 12'h070;
localparam [11:0] ERX_REG_CFG_CENTRE   = 12'h074;
localparam [11:0] ERX_REG_CDR_PHASE    = 12'h080;
localparam [11:0] ERX_REG_CDR_INT      = 12'h084;
localparam [11:0] ERX_REG_AGC_STATUS   = 12'h088;
localparam [11:0] ERX_REG_SNR          = 12'h08C;
localparam [11:0] ERX_REG_MSE          = 12'h090;
localparam [11:0] ERX_REG_CNT_FFE_SAT  = 12'h0A0;
localparam [11:0] ERX_REG_CNT_BM_SAT   = 12'h0A4;
localparam [11:0] ERX_REG_CNT_CDR_CLAMP = 12'h0A8;
localparam [11:0] ERX_REG_CNT_INT_BOUND = 12'h0AC;
localparam [11:0] ERX_REG_CNT_COEF_CLIP = 12'h0B0;
localparam [11:0] ERX_REG_CNT_AGC_LIMIT = 12'h0B4;
localparam [11:0] ERX_REG_CNT_HIST_SAT = 12'h0B8;
localparam [11:0] ERX_REG_PRBS_BITS_LO = 12'h0C0;
localparam [11:0] ERX_REG_PRBS_BITS_HI = 12'h0C4;
localparam [11:0] ERX_REG_PRBS_ERRS_LO = 12'h0C8;
localparam [11:0] ERX_REG_PRBS_ERRS_HI = 12'h0CC;
localparam [11:0] ERX_REG_SHADOW0      = 12'h100;   // + 4k
localparam [11:0] ERX_REG_BOUND0       = 12'h200;   // + 4k
localparam [11:0] ERX_REG_ACTIVE0      = 12'h300;   // + 4k
localparam [11:0] ERX_REG_SNAPSHOT0    = 12'h380;   // + 4k

localparam [31:0] ERX_ID_VALUE         = 32'h4552_5844;

// CTRL
localparam integer ERX_CTRL_ENABLE      = 0;
localparam integer ERX_CTRL_SOFT_RESET  = 1;
localparam integer ERX_CTRL_MANUAL      = 2;
localparam integer ERX_CTRL_SHADOW_EDIT = 3;
localparam integer ERX_CTRL_ADAPT_HOLD  = 4;
localparam integer ERX_CTRL_PIN_EN      = 5;

// CMD
localparam integer ERX_CMD_LOAD         = 0;
localparam integer ERX_CMD_CAPTURE      = 1;
localparam integer ERX_CMD_RESTART      = 2;
localparam integer ERX_CMD_CNT_SNAP     = 3;
localparam integer ERX_CMD_CNT_CLR      = 4;
localparam integer ERX_CMD_HIST_CLEAR   = 5;
localparam integer ERX_CMD_PRBS_RESYNC  = 6;
localparam integer ERX_CMD_W            = 7;

// STATUS
localparam integer ERX_STATUS_STATE_LSB = 0;
localparam integer ERX_STATUS_LOCK      = 4;
localparam integer ERX_STATUS_LOS       = 5;
localparam integer ERX_STATUS_EPOCH     = 6;
localparam integer ERX_STATUS_HIST_BUSY = 7;
localparam integer ERX_STATUS_PRBS_SYNC = 8;
localparam integer ERX_STATUS_PRBS_ZERO = 9;
localparam integer ERX_STATUS_PRBS_SAT  = 10;
localparam integer ERX_STATUS_CNT_SAT   = 11;
localparam integer ERX_STATUS_RETRY_LSB = 16;

// INTERRUPTS
localparam integer ERX_IRQ_LOCK         = 0;
localparam integer ERX_IRQ_LOL          = 1;
localparam integer ERX_IRQ_LOS          = 2;
localparam integer ERX_IRQ_RETRY_LIMIT  = 3;
localparam integer ERX_IRQ_PRBS_LOCK    = 4;
localparam integer ERX_IRQ_PRBS_ERR     = 5;
localparam integer ERX_IRQ_HIST_DONE    = 6;
localparam integer ERX_IRQ_SNR_DONE     = 7;
localparam integer ERX_IRQ_CNT_SAT      = 8;
localparam integer ERX_IRQ_W            = 9;

// MANUAL
localparam integer ERX_MAN_CDR_RUN        = 0;
localparam integer ERX_MAN_CDR_INTEGRATE  = 1;
localparam integer ERX_MAN_GAIN_TRACK     = 2;
localparam integer ERX_MAN_AGC_RUN        = 3;
localparam integer ERX_MAN_AGC_LEVEL_HOLD = 4;
localparam integer ERX_MAN_TAP_EN         = 5;
localparam integer ERX_MAN_ALPHA_EN       = 6;
localparam integer ERX_MAN_LEVEL_EN       = 7;
localparam integer ERX_MAN_THR_EN         = 8;
localparam integer ERX_MAN_MLSE_DEC       = 9;
localparam integer ERX_MAN_W              = 10;

// CFG_MU
localparam integer ERX_MU_TAP_VOTE_TRK   = 19;
localparam integer ERX_MU_ALPHA_VOTE_TRK = 23;
localparam integer ERX_MU_ALPHA_SLOW_TRK = 27;

// CFG_ACQ
localparam integer ERX_ACQ_WIN_LSB      = 0;
localparam integer ERX_ACQ_WIN_W        = 3;
localparam integer ERX_ACQ_PULL_LSB     = 4;
localparam integer ERX_ACQ_PULL_W       = 4;
localparam integer ERX_ACQ_CONFIRM_LSB  = 8;
localparam integer ERX_ACQ_CONFIRM_W    = 4;
localparam integer ERX_ACQ_SMOOTH_LSB   = 12;
localparam integer ERX_ACQ_SMOOTH_W     = 3;
localparam integer ERX_ACQ_SPAN_LSB     = 16;
localparam integer ERX_ACQ_SPAN_W       = 8;
localparam integer ERX_ACQ_REPEAT_LSB   = 24;
localparam integer ERX_ACQ_REPEAT_W     = 4;
localparam integer ERX_ACQ_MARGIN_LSB   = 28;
localparam integer ERX_ACQ_MARGIN_W     = 4;

// CFG_LOCK
localparam integer ERX_LOCK_ALPHA_SETTLE_LSB = 16;
localparam integer ERX_LOCK_ALPHA_SETTLE_W   = 4;

// CFG_CENTRE
localparam integer ERX_CTR_LEXT_LSB     = 0;
localparam integer ERX_CTR_LEXT_W       = 3;
localparam integer ERX_CTR_SLEW_LSB     = 4;
localparam integer ERX_CTR_SLEW_W       = 2;
localparam integer ERX_CTR_PASSES_LSB   = 8;
localparam integer ERX_CTR_PASSES_W     = 2;
localparam integer ERX_CTR_TOL_LSB      = 12;
localparam integer ERX_CTR_TOL_W        = 2;
localparam integer ERX_CTR_BINS         = 16;
localparam integer ERX_CTR_BIN_W        = 12;
localparam integer ERX_CTR_SMOOTH_W     = 15;
localparam integer ERX_CTR_CONFIRM_W    = 29;
localparam integer ERX_CTR_LIMIT_W      = 33;
localparam integer ERX_CTR_PICK_LAT     = 8;

// CFG_MON
localparam integer ERX_MON_SNR_EN       = 0;
localparam integer ERX_MON_SNR_LOG2_LSB = 4;
localparam integer ERX_MON_SNR_LOG2_W   = 5;
localparam integer ERX_MON_SNR_LOG2_MIN = 8;
localparam integer ERX_MON_SNR_LOG2_MAX = 20;
localparam integer ERX_MON_PRBS_EN      = 12;
localparam integer ERX_MON_PRBS_THR_LSB = 16;
localparam integer ERX_MON_PRBS_THR_W   = 12;

// IMPLEMENTED WIDTHS OF THE CONFIGURATION BUSES
localparam integer ERX_CTRL_W         = 6;
localparam integer ERX_CFG_FFE_W      = 18;
localparam integer ERX_CFG_CDR_W      = 24;
localparam integer ERX_CFG_PIN_W      = 27;
localparam integer ERX_CFG_AGC_W      = 30;
localparam integer ERX_CFG_LOCK_W     = 20;
localparam integer ERX_CFG_ACQ_W      = 32;
localparam integer ERX_CFG_CENTRE_W   = 14;
localparam integer ERX_ERR_MAX_W      = 16;
localparam integer ERX_CFG_MON_W      = 28;
localparam integer ERX_RETRY_W        = 8;
localparam integer ERX_HIST_ADDR_W    = 9;

// RESET VALUES
localparam [31:0] ERX_RST_CFG_FFE     = 32'h0000_2003;
localparam [31:0] ERX_RST_CFG_CDR     = 32'h0010_6222;
localparam [31:0] ERX_RST_CFG_PIN     = 32'h0001_0000;
localparam [31:0] ERX_RST_CFG_MU      = 32'h2888_4110;
localparam [31:0] ERX_RST_CFG_AGC     = 32'h20C4_4020;
localparam [31:0] ERX_RST_CFG_LOS     = 32'h1010_1008;
localparam [31:0] ERX_RST_CFG_LOCK    = 32'h0008_4183;
localparam [31:0] ERX_RST_ERR_MAX     = 32'h0000_0200;
localparam [31:0] ERX_RST_PV_MAX      = 32'h0008_0000;
localparam [31:0] ERX_RST_CFG_ACQ     = 32'h230C_2332;
localparam [31:0] ERX_RST_CFG_CENTRE  = 32'h0000_1020;
localparam [31:0] ERX_RST_TIMEOUT0    = 32'h0040_0040;
localparam [31:0] ERX_RST_TIMEOUT1    = 32'h0040_0100;
localparam [31:0] ERX_RST_TIMEOUT2    = 32'h0040_0100;
localparam [31:0] ERX_RST_RETRY_LIMIT = 32'h0000_0008;
localparam [31:0] ERX_RST_CFG_MON     = 32'h0040_00C0;

// PRESETS, COEFFICIENT UNITS, INDEX k
localparam integer ERX_PRESET_MAIN_TAP = 3;
localparam integer ERX_PRESET_MAIN_VAL = 128;
localparam integer ERX_PRESET_THR0     = -64;
localparam integer ERX_PRESET_THR1     = 0;
localparam integer ERX_PRESET_THR2     = 64;
localparam integer ERX_PRESET_LVL0     = -96;
localparam integer ERX_PRESET_LVL1     = -32;
localparam integer ERX_PRESET_LVL2     = 32;
localparam integer ERX_PRESET_LVL3     = 96;
localparam integer ERX_BOUND_TAP_LO    = -512;
localparam integer ERX_BOUND_TAP_HI    = 511;
localparam integer ERX_BOUND_LVL_LO    = -256;
localparam integer ERX_BOUND_LVL_HI    = 255;
localparam integer ERX_BOUND_ALPHA_LO  = 0;
localparam integer ERX_BOUND_ALPHA_HI  = 48;
/* verilator lint_on UNUSEDPARAM */
