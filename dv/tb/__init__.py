"""Top-level testbench components of the detector."""

from tb.clock_reset import ClockReset
from tb.radio_timer import RadioTimer
from tb.re_source import ReSource, ReBeat, pack_re_beat
from tb.chan_source import ChannelSource, ChannelBeat, pack_channel_row
from tb.apb import ApbDriver, ApbResult
from tb.llr_sink import LlrSink, LlrBeat
from tb.env import SlvEnv
from tb.scoreboard import Scoreboard
from tb.stimulus import Scenario

__all__ = [
    "ClockReset", "RadioTimer", "ReSource", "ReBeat", "pack_re_beat", "ChannelSource", "ChannelBeat",
    "pack_channel_row", "ApbDriver", "ApbResult", "LlrSink", "LlrBeat", "SlvEnv", "Scoreboard", "Scenario",
]
