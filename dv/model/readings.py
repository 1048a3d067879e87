# Points the specification leaves open. The model reads each one from here
# only, so another reading is a one-line change.

# APB read data and the soft-reset check come from the register values of
# cycle e + APB_SAMPLE, e being the edge that completes the access.
APB_SAMPLE = -2

# A state with timeout T lasts max(T, 1) * 64 + TIMEOUT_EXTRA cycles (AGC: max(T, 1) * 64 frames
# of 128 / NSYM cycles, MLSE: max(T, 1) * 64 units of 2^X cycles, each plus TIMEOUT_EXTRA).
TIMEOUT_EXTRA = 0

# Main cursor, target unit and decimation of the adaptation of block b are
# those of cycle b + STATIC_CONFIG_CYCLE.
STATIC_CONFIG_CYCLE = 0

# The threshold rule also moves on a valid block without decimated positions.
THRESHOLD_NEEDS_POSITION = False

# Histogram sweep: busy in the 128 cycles after the reset edge or the clear
# command's cycle.
SWEEP_CYCLES = 128

# A programmed U of 0 stays 0 (the format table starts at 1).
TARGET_U_ZERO = 0

# A programmed LOL_COUNT of 0 acts as this.
ZERO_COUNT = 1

# The SNR accumulator clears and holds while SNR_EN is clear.
SNR_CLEAR_WHEN_DISABLED = True

# irq follows IRQ_RAW & IRQ_ENABLE in the same cycle, not one cycle later.
IRQ_REGISTERED = False
