#!/usr/bin/env python3
"""The false candidate rejected once at its expected window, the acquisition on the next unique
word judged at the unique word after it, lock at the rule's frame and exact positions from the
acquisition on."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsc_common"))
import fsclib  # noqa: E402
import relock  # noqa: E402
from common import SCENARIOS  # noqa: E402


def main():
    args = fsclib.parse_args()
    relock.run_checks(args, SCENARIOS, verdicts_first=True)


if __name__ == "__main__":
    main()
