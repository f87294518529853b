#!/usr/bin/env python3
"""Lock, a 2,000-symbol dropout that ends inside a unique word, then one or two false candidates on
the data of that frame before the next unique word, for CONFIRM_N 1 to 3."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
import relock  # noqa: E402
from common import scenarios  # noqa: E402


def main():
    args = fsclib.parse_args()
    relock.generate(args, scenarios(args.case))


if __name__ == "__main__":
    main()
