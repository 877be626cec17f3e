# =============================================================================
# __init__.py
# Adaptation units of the bit-exact model
# =============================================================================

from .background import AdaptConfig, SlotState, run_slot
from .memory import CLEAR, TRANSFER, ModelMemory
from .scheduler import (CLS_DTD, CLS_TONE, CLS_XFER, IDLE, TRACKING, URGENT,
                        SlotScheduler)
from .system import AdaptSystem, ChannelConfig, FrameOutput
from .transfer import TransferConfig, TransferControl

__all__ = ["AdaptConfig", "SlotState", "run_slot", "ModelMemory", "TRANSFER",
           "CLEAR", "SlotScheduler", "IDLE", "TRACKING", "URGENT", "CLS_XFER",
           "CLS_DTD", "CLS_TONE", "AdaptSystem", "ChannelConfig", "FrameOutput",
           "TransferConfig", "TransferControl"]
