#!/usr/bin/env python3
"""Lock, a 2,000-symbol dropout that ends 16 symbols into a unique word, and a false candidate on
data 10 to 41 of that frame, whose flywheel then passes its frame end just after the next unique
word."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
import relock  # noqa: E402
from common import SCENARIOS  # noqa: E402


def main():
    args = fsclib.parse_args()
    relock.generate(args, SCENARIOS)


if __name__ == "__main__":
    main()
