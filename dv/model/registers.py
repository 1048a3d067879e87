import numpy as np

# OFFSETS
ID = 0x000
PARAM = 0x004
CTRL = 0x008
CMD = 0x00C
STATUS = 0x010
IRQ_RAW = 0x014
IRQ_ENABLE = 0x018
IRQ_STATUS = 0x01C
CFG_FFE = 0x020
CFG_CDR = 0x024
CFG_PIN = 0x028
CFG_MU = 0x02C
CFG_AGC = 0x030
CFG_LOS = 0x034
CFG_LOCK = 0x038
ERR_MAX = 0x03C
PV_MAX = 0x040
CFG_ACQ = 0x044
TIMEOUT0 = 0x048
TIMEOUT1 = 0x04C
TIMEOUT2 = 0x050
RETRY_LIMIT = 0x054
MANUAL = 0x058
FREEZE = 0x05C
CFG_MON = 0x060
HIST_CTRL = 0x064
HIST_LEN = 0x068
HIST_ADDR = 0x06C
HIST_DATA = 0x070
CFG_CENTRE = 0x074
CDR_PHASE = 0x080
CDR_INT = 0x084
AGC_STATUS = 0x088
SNR = 0x08C
MSE = 0x090
COUNTERS = [0x0A0, 0x0A4, 0x0A8, 0x0AC, 0x0B0, 0x0B4, 0x0B8]
PRBS_BITS_LO = 0x0C0
PRBS_BITS_HI = 0x0C4
PRBS_ERRS_LO = 0x0C8
PRBS_ERRS_HI = 0x0CC
SHADOW0 = 0x100
BOUND0 = 0x200
ACTIVE0 = 0x300
SNAPSHOT0 = 0x380

ID_VALUE = 0x45525844

# event counter order, as in COUNTERS
EVENT_FFE_SAT, EVENT_BM_SAT, EVENT_CDR_CLAMP, EVENT_INT_BOUND, EVENT_COEF_CLIP, EVENT_AGC_LIMIT, EVENT_HIST_SAT = range(7)

# CTRL, CMD, MANUAL, IRQ bits
MU_TAP_VOTE_TRK, MU_ALPHA_VOTE_TRK, MU_ALPHA_SLOW_TRK = (1 << 19, 1 << 23, 1 << 27)
CTRL_ENABLE, CTRL_SOFT_RESET, CTRL_MANUAL, CTRL_SHADOW_EDIT, CTRL_ADAPT_HOLD, CTRL_PIN_EN = (1 << i for i in range(6))
CMD_LOAD, CMD_CAPTURE, CMD_RESTART, CMD_CNT_SNAP, CMD_CNT_CLR, CMD_HIST_CLEAR, CMD_PRBS_RESYNC = (1 << i for i in range(7))
(MAN_CDR_RUN, MAN_CDR_INTEGRATE, MAN_GAIN_TRACK, MAN_AGC_RUN, MAN_AGC_LEVEL_HOLD,
 MAN_TAP_EN, MAN_ALPHA_EN, MAN_LEVEL_EN, MAN_THR_EN, MAN_MLSE_DEC) = (1 << i for i in range(10))
(IRQ_LOCK, IRQ_LOL, IRQ_LOS, IRQ_RETRY_LIMIT, IRQ_PRBS_LOCK, IRQ_PRBS_ERR,
 IRQ_HIST_DONE, IRQ_SNR_DONE, IRQ_CNT_SAT) = (1 << i for i in range(9))

# read/write masks of the plain configuration registers, and reset values
CONFIG = {
    CTRL: (0x0000003F, 0),
    IRQ_ENABLE: (0x000001FF, 0),
    CFG_FFE: (0x00033F07, 0x00002003),
    CFG_CDR: (0x00FFFFFF, 0x00106222),
    CFG_PIN: (0x07FF03FF, 0x00010000),
    CFG_MU: (0x7FFF7777, 0x28884110),
    CFG_AGC: (0x3FF7FF3F, 0x20C44020),
    CFG_LOS: (0xFFFFFF3F, 0x10101008),
    CFG_LOCK: (0x000FFFFF, 0x00084183),
    ERR_MAX: (0x0000FFFF, 0x00000200),
    PV_MAX: (0xFFFFFFFF, 0x00080000),
    CFG_ACQ: (0xFFFF7FF7, 0x230C2332),
    CFG_CENTRE: (0x00003337, 0x00001020),
    TIMEOUT0: (0xFFFFFFFF, 0x00400040),
    TIMEOUT1: (0xFFFFFFFF, 0x00400100),
    TIMEOUT2: (0xFFFFFFFF, 0x00400100),
    RETRY_LIMIT: (0x000000FF, 0x00000008),
    MANUAL: (0x000003FF, 0),
    FREEZE: (0x00FFFFFF, 0),
    CFG_MON: (0x0FFF11F1, 0x004000C0),
    HIST_CTRL: (0x00000001, 0),
    HIST_LEN: (0xFFFFFFFF, 0),
    HIST_ADDR: (0x000001FF, 0),
}

# datapath-owned registers, refused while the soft reset is set
DATAPATH_OWNED = {CMD, STATUS, HIST_DATA, CDR_PHASE, CDR_INT, AGC_STATUS, SNR, MSE,
                  PRBS_BITS_LO, PRBS_BITS_HI, PRBS_ERRS_LO, PRBS_ERRS_HI} | set(COUNTERS)

# COEFFICIENTS
NCOEF = 24
K_THR0 = 16
K_ALPHA = 19
K_LVL0 = 20
WIDTH = np.array([10] * 16 + [9] * 3 + [6] + [9] * 4)
FRACTION = np.array([6] * 16 + [7] * 3 + [10] + [7] * 4)
SIGNED = np.array([True] * 19 + [False] + [True] * 4)
PRESETS = np.array([0, 0, 0, 128] + [0] * 12 + [-64, 0, 64, 0, -96, -32, 32, 96])
BOUND_LO = np.array([-512] * 16 + [-256] * 3 + [0] + [-256] * 4)
BOUND_HI = np.array([511] * 16 + [255] * 3 + [48] + [255] * 4)
ALPHA_MAX = 48


def field_value(raw, k):
    # stored field bits to the coefficient value
    width = int(WIDTH[k])
    raw &= (1 << width) - 1
    if SIGNED[k] and raw >> (width - 1):
        raw -= 1 << width
    return raw


def field_bits(value, k):
    return value & ((1 << int(WIDTH[k])) - 1)


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_u32(value):
    return value & 0xFFFFFFFF


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if strobe >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask


def accumulator_limits(k, low, high):
    # [lo * 2^F, hi * 2^F + 2^F - 1], alpha bounds capped at 48
    if k == K_ALPHA:
        low = min(low, ALPHA_MAX)
        high = min(high, ALPHA_MAX)
    scale = 1 << int(FRACTION[k])
    return low * scale, high * scale + scale - 1
