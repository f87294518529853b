"""Puku-DEMOD reference model"""

from . import common, dec, fe, regs

__all__ = ["common", "dec", "fe", "regs"]
