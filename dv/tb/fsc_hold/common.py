"""Scenario of the hold test, shared by its generator and checker."""

LEAD = 300
FRAMES = 8
# A guard this wide makes the held ranges pass half the frame, so the budget stops the hold
REF_LEAD = 300
REF_GUARD = 60
