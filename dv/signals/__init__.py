# =============================================================================
# __init__.py
# Test signals: noise, echo paths, speech-like talkers
# =============================================================================

from .echo import EchoPath, sparse_echo_path
from .mix import DoubleTalk, double_talk, frames_of, to_int16
from .noise import band_limited_noise, level_to_rms
from .speech import speech_like

__all__ = ["EchoPath", "sparse_echo_path", "DoubleTalk", "double_talk",
           "frames_of", "to_int16", "band_limited_noise", "level_to_rms",
           "speech_like"]
