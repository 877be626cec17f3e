# =============================================================================
# __init__.py
# Bit-exact reference model of the echo canceller
# =============================================================================

from . import codec, regmap
from .block import EMPTY, HELD, LOST, TAKEN, SlecModel
from .canceller import ChannelCanceller
from .filter import DcBlocker

__all__ = ["codec", "regmap", "SlecModel", "ChannelCanceller", "DcBlocker",
           "TAKEN", "HELD", "LOST", "EMPTY"]
