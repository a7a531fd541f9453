import os
import pickle

import cocotb

from model.top_model import EventLogModel, TopModel, check_stream_invariants, compare


class Scoreboard:
    """Runs the top model on the environment's logs and checks the LLR stream against it.

    SLV_LLR_AGNOSTIC=1 in the environment leaves the LLR values out.
    check() raises AssertionError listing every disagreement: predicted against
    observed beats (TDATA where predicted, TKEEP, TLAST, TUSER and, with
    check_timing, the cycle), the stream invariants, the sink's AXI4-Stream
    faults, the model's rule violations (transfers accepted when the
    specification says they wait) and, if given, the design's counters.
    """

    def __init__(self, env, llr_values=None):
        self.env = env
        if llr_values is None:
            llr_values = os.environ.get("SLV_LLR_AGNOSTIC", "0") != "1"
        self.llr_values = llr_values
        self.model = None
        self.comparison = None

    def save(self, path):
        """Keep the monitor logs so that the model can be rerun offline on a failing case."""
        env = self.env
        logs = dict(apb=env.apb.log, strobes=env.timer.strobes, re=env.re.accepted, ch=env.ch.accepted,
                    resets=env.resets, llr=env.sink.beats)
        with open(path, "wb") as handle:
            pickle.dump(logs, handle)

    def predict(self):
        env = self.env
        self.model = TopModel(llr_values=self.llr_values)
        self.expected = self.model.run(env.apb.log, env.timer.strobes, env.re.accepted, env.ch.accepted, env.resets)
        return self.expected

    def check(self, check_timing=False, counters=None, extra_errors=()):
        env = self.env
        expected = self.predict()
        self.comparison = compare(expected, env.sink.beats, env.resets, check_timing)
        errors = list(extra_errors)
        errors += self.comparison.errors
        errors += check_stream_invariants(env.sink.beats, env.resets)
        errors += [f"sink: {text}" for text in env.sink.errors[:10]]
        errors += [f"rule: {text}" for text in self.model.violations[:10]]
        if counters is not None:
            for name, value in self.model.counters.items():
                if counters.get(name) != value:
                    errors.append(f"counter {name} reads {counters.get(name)}, model {value}")
            for name, value in self.model.irc_counters.items():
                if name in counters and counters[name] != value:
                    errors.append(f"counter {name} reads {counters[name]}, model {value}")
        mode = ("LLR values compared with the lane model" if not self.model.llr_agnostic
                else "LLR-agnostic mode: no lane model, values compared only for erased tiles")
        cocotb.log.info("%s", mode)
        cocotb.log.info("scoreboard: %d tiles predicted, %s", len(self.model.tiles), self.comparison.summary())
        cocotb.log.info("model counters %s %s, commits %s", self.model.counters, self.model.irc_counters,
                        [(cycle, slot) for cycle, slot, _ in self.model.commits])
        if counters is not None:
            cocotb.log.info("design counters %s", counters)
        for text in errors[:30]:
            cocotb.log.error("%s", text)
        if errors:
            self.save("scoreboard_logs.pkl")
        assert not errors, f"{len(errors)} disagreements, first: {errors[0]}"
        return self.comparison

    def check_events(self, sink_always_ready=False, latency=None):
        """Event records and every read of an event register against the event log model.

        Runs the model first if check() has not. sink_always_ready lets the model
        take the issue of erased tiles from their last beats. Raises
        AssertionError on any disagreement or undecided read, and returns the
        EventLogModel for the test's own checks.
        """
        env = self.env
        if self.model is None:
            self.predict()
        events = EventLogModel(self.model, env.timer.time_at, latency)
        events.build(self.expected, env.sink.beats, env.timer.strobes, env.resets, sink_always_ready)
        events.replay(env.apb.log, env.resets)
        errors = events.check_apb()
        cocotb.log.info("event model: %d records (SLV_EVLOG_LAT %s), %d lost, %d event register reads checked, "
                        "reads meeting an arrival %s", len(events.records), events.latency,
                        sum(not getattr(r, "logged", True) for r in events.records), len(events.reads),
                        events.meetings)
        for record in events.records[:40]:
            cocotb.log.info("model record: %s%s", record, "" if getattr(record, "logged", True) else " (lost)")
        for text in errors[:30]:
            cocotb.log.error("%s", text)
        if errors:
            self.save("scoreboard_logs.pkl")
        assert not errors, f"{len(errors)} event disagreements, first: {errors[0]}"
        return events
