// Register offsets, fields and reset values of the ADC calibration register file.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// OFFSETS
localparam [11:0] ERX_ADCCAL_REG_ID                  = 12'h000;
localparam [11:0] ERX_ADCCAL_REG_PARAM               = 12'h004;
localparam [11:0] ERX_ADCCAL_REG_CTRL                = 12'h008;
localparam [11:0] ERX_ADCCAL_REG_CMD                 = 12'h00C;
localparam [11:0] ERX_ADCCAL_REG_STATUS              = 12'h010;
localparam [11:0] ERX_ADCCAL_REG_IRQ_RAW             = 12'h014;
localparam [11:0] ERX_ADCCAL_REG_IRQ_ENABLE          = 12'h018;
localparam [11:0] ERX_ADCCAL_REG_IRQ_STATUS          = 12'h01C;
localparam [11:0] ERX_ADCCAL_REG_CFG_ROUND           = 12'h020;
localparam [11:0] ERX_ADCCAL_REG_CFG_SHIFT           = 12'h024;
localparam [11:0] ERX_ADCCAL_REG_BOUND_OFFSET        = 12'h028;
localparam [11:0] ERX_ADCCAL_REG_BOUND_GAIN          = 12'h02C;
localparam [11:0] ERX_ADCCAL_REG_BOUND_SKEW          = 12'h030;
localparam [11:0] ERX_ADCCAL_REG_CFG_SETTLE          = 12'h034;
localparam [11:0] ERX_ADCCAL_REG_CFG_STALL           = 12'h038;
localparam [11:0] ERX_ADCCAL_REG_CFG_CONV            = 12'h03C;
localparam [11:0] ERX_ADCCAL_REG_SWEEP_COUNT         = 12'h040;
localparam [11:0] ERX_ADCCAL_REG_CNT_CLIP_OFFSET     = 12'h044;
localparam [11:0] ERX_ADCCAL_REG_CNT_CLIP_GAIN       = 12'h048;
localparam [11:0] ERX_ADCCAL_REG_CNT_CLIP_SKEW       = 12'h04C;
localparam [11:0] ERX_ADCCAL_REG_CNT_DISCARD_INVALID = 12'h050;
localparam [11:0] ERX_ADCCAL_REG_CNT_DISCARD_LOS     = 12'h054;
localparam [11:0] ERX_ADCCAL_REG_CNT_DISCARD_BALANCE = 12'h058;
localparam [11:0] ERX_ADCCAL_REG_SLICE_INDEX         = 12'h060;
localparam [11:0] ERX_ADCCAL_REG_TRIM_WRITE          = 12'h064;
localparam [11:0] ERX_ADCCAL_REG_FREEZE_WRITE        = 12'h068;
localparam [11:0] ERX_ADCCAL_REG_RB_EST_OFFSET       = 12'h070;
localparam [11:0] ERX_ADCCAL_REG_RB_EST_GAIN         = 12'h074;
localparam [11:0] ERX_ADCCAL_REG_RB_EST_SKEW         = 12'h078;
localparam [11:0] ERX_ADCCAL_REG_RB_ACC_OFFSET       = 12'h07C;
localparam [11:0] ERX_ADCCAL_REG_RB_ACC_GAIN         = 12'h080;
localparam [11:0] ERX_ADCCAL_REG_RB_ACC_SKEW         = 12'h084;
localparam [11:0] ERX_ADCCAL_REG_RB_STATE            = 12'h088;

localparam [31:0] ERX_ADCCAL_ID_VALUE                = 32'h4144_4343;

// CTRL
localparam integer ERX_ADCCAL_CTRL_ENABLE       = 0;
localparam integer ERX_ADCCAL_CTRL_SOFT_RESET   = 1;
localparam integer ERX_ADCCAL_CTRL_KIND_EN_LSB  = 4;   // kind k at bit 4 + k
localparam integer ERX_ADCCAL_CTRL_POLARITY     = 8;

// CMD
localparam integer ERX_ADCCAL_CMD_CNT_CLR       = 0;

// STATUS
localparam integer ERX_ADCCAL_STATUS_PHASE_LSB  = 0;
localparam integer ERX_ADCCAL_STATUS_CONVERGED  = 4;
localparam integer ERX_ADCCAL_STATUS_STALLED    = 5;
localparam integer ERX_ADCCAL_STATUS_CNT_SAT    = 6;
localparam integer ERX_ADCCAL_STATUS_PINNED_LSB = 8;
localparam integer ERX_ADCCAL_STATUS_CONV_LSB   = 16;

// INTERRUPTS
localparam integer ERX_ADCCAL_IRQ_CONVERGED     = 0;
localparam integer ERX_ADCCAL_IRQ_BOUND         = 1;
localparam integer ERX_ADCCAL_IRQ_STALL         = 2;
localparam integer ERX_ADCCAL_IRQ_W             = 3;

// CFG_ROUND
localparam integer ERX_ADCCAL_ROUND_K_LSB       = 0;
localparam integer ERX_ADCCAL_ROUND_MAG_LSB     = 8;
localparam integer ERX_ADCCAL_ROUND_MIN_LSB     = 16;

// CFG_SHIFT, kind k at bit 8k
localparam integer ERX_ADCCAL_SHIFT_STRIDE      = 8;

// BOUND_*
localparam integer ERX_ADCCAL_BOUND_LO_LSB      = 0;
localparam integer ERX_ADCCAL_BOUND_HI_LSB      = 8;

// CFG_CONV
localparam integer ERX_ADCCAL_CONV_STEP_LSB     = 0;
localparam integer ERX_ADCCAL_CONV_SWEEPS_LSB   = 8;

// SLICE ACCESS
localparam integer ERX_ADCCAL_INDEX_W           = 7;
localparam integer ERX_ADCCAL_TRIM_CODE_LSB     = 0;
localparam integer ERX_ADCCAL_TRIM_KIND_LSB     = 8;
localparam integer ERX_ADCCAL_RB_PENDING_LSB    = 0;
localparam integer ERX_ADCCAL_RB_FREEZE_LSB     = 4;

// RESET VALUES
localparam [31:0] ERX_ADCCAL_RST_CTRL           = 32'h0000_0170;
localparam [31:0] ERX_ADCCAL_RST_STATUS         = 32'h0000_0001;
localparam [31:0] ERX_ADCCAL_RST_CFG_ROUND      = 32'h0010_080F;
localparam [31:0] ERX_ADCCAL_RST_CFG_SHIFT      = 32'h0002_0605;
localparam [31:0] ERX_ADCCAL_RST_BOUND          = 32'h0000_1F20;
localparam [31:0] ERX_ADCCAL_RST_CFG_SETTLE     = 32'h0000_0040;
localparam [31:0] ERX_ADCCAL_RST_CFG_STALL      = 32'h0000_1000;
localparam [31:0] ERX_ADCCAL_RST_CFG_CONV       = 32'h0000_0801;
/* verilator lint_on UNUSEDPARAM */
