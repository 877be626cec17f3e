# =============================================================================
# __init__.py
# Top-level testbench components
# =============================================================================

from .ecc import EccHelper, scrub_cycles
from .env import AdaptiveTopEnv, TopEnv, defer_tick, model_options
from .framer import Item, StreamDriver, Traffic, item, random_words
from .monitor import CheckError, PortMonitor
from .registers import RegisterHelper

__all__ = ["AdaptiveTopEnv", "TopEnv", "defer_tick", "model_options", "Item", "StreamDriver", "Traffic",
           "item", "random_words", "CheckError", "PortMonitor", "RegisterHelper", "EccHelper",
           "scrub_cycles"]
