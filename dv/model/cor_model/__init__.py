"""Coriander-FRB transaction-level model."""

from . import fixed
from . import quant
from . import fft
from . import prototype
from . import channelizer
from . import checker
from . import metrics
from . import synthesis
from . import ring

__all__ = [
    "fixed",
    "quant",
    "fft",
    "prototype",
    "channelizer",
    "checker",
    "metrics",
    "synthesis",
    "ring",
]
