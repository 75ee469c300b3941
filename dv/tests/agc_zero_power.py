#!/usr/bin/env python3
# AGC gain after blocks of zero power

import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.tests import agc_limit  # noqa: E402

# At the limit this level rounds every output to 0, so the blocks after the drop
# have zero power, whose log2 is taken as 0
LOW_AMPLITUDE = 1448

if __name__ == "__main__":
    sys.exit(agc_limit.main(low_amplitude=LOW_AMPLITUDE, name="agc_zero_power"))
