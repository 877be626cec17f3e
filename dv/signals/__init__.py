# =============================================================================
# __init__.py
# Test signals: noise, echo paths, speech-like talkers
# =============================================================================

from .background import power_dbfs, room_noise
from .change import PathChange, changing_echo, path_change_call
from .echo import EchoPath, sparse_echo_path
from .mix import DoubleTalk, double_talk, frames_of, to_int16
from .near import Scene, converge_then_talk, near_end_speech, scene_of
from .noise import band_limited_noise, level_to_rms
from .speech import speech_like
from .suppress import dbm0, far_then_near, line_noise_call
from .tone import answer_tone, dbm0_to_peak, first_reversal, tone

__all__ = ["EchoPath", "sparse_echo_path", "DoubleTalk", "double_talk",
           "frames_of", "to_int16", "band_limited_noise", "level_to_rms",
           "speech_like", "tone", "answer_tone", "dbm0_to_peak", "first_reversal",
           "room_noise", "power_dbfs", "PathChange", "changing_echo", "path_change_call",
           "Scene", "converge_then_talk", "near_end_speech", "scene_of",
           "dbm0", "line_noise_call", "far_then_near"]
