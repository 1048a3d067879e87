#!/usr/bin/env python3
"""Print the case items of the SNR log table used in rtl/erx_mon_log2.v."""

import math

FRACTION_BITS = 6

for index in range(1 << FRACTION_BITS):
    value = math.floor(64.0 * math.log2(1.0 + index / 64.0) + 0.5)
    print(f"      6'd{index}: log_fraction = 6'd{value};")
