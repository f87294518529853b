"""Scenario of the hold test, shared by its generator and checker."""

LEAD = 300
FRAMES = 20
REF_GUARD = 8
TIMING_DROP = 300
