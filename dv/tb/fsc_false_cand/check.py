#!/usr/bin/env python3
"""Lock after the dropout at the unique word of frame CONFIRM_N after the first clean unique word,
as if no false candidate had been there, and one rejection per false candidate."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
import relock  # noqa: E402
from common import scenarios  # noqa: E402


def main():
    args = fsclib.parse_args()
    relock.run_checks(args, scenarios(args.case))


if __name__ == "__main__":
    main()
