import json

import pytest

import test_accept_irc as accept

NAMED = (30, 27)


def ratio_failure(point, ratio):
    inr, snr = point
    return accept.failure("ber_ratio", f"INR {inr} dB, {snr} dB: BER ratio {ratio:.3f}", list(point), ratio)


KNOWN = ratio_failure(NAMED, 1.318)

# failures that must fail the test, alone and beside the named point's ratio
OTHERS = {
    "ratio_other_point": ratio_failure((30, 24), 1.300),
    "ratio_other_inr": ratio_failure((20, 27), 1.300),
    "vectors_named_point": accept.failure("vectors", "INR 30 dB, 27 dB: only 1900 vectors", [30, 27]),
    "reference_errors_named_point": accept.failure("reference_errors", "INR 30 dB, 27 dB: only 12 reference errors",
                                                   [30, 27]),
    "tiles_named_point": accept.failure("tiles", "INR 30 dB, 27 dB: 0 IRC and 168 plain tiles with LLRs", [30, 27]),
    "erased": accept.failure("erased", "2 tiles erased"),
    "counters": accept.failure("counters", "IRC error counters {'IRC_MISMATCH': 1}"),
    "port": accept.failure("port", "1 port or ordering errors, first: 3 LLR beats beyond the expected tiles"),
}


def test_no_failure_passes():
    assert accept.known_issue([], NAMED) is None
    assert accept.known_issue([], None) is None


def test_named_ratio_alone_is_the_known_issue():
    reason = accept.known_issue([KNOWN], NAMED)
    assert reason.startswith("known issue:")
    assert "1.318" in reason and "30 dB" in reason and "27 dB" in reason


def test_named_ratio_measured_in_the_run_is_reported():
    assert "1.402" in accept.known_issue([ratio_failure(NAMED, 1.402)], NAMED)


def test_named_ratio_fails_without_a_known_point():
    with pytest.raises(AssertionError, match="1.318"):
        accept.known_issue([KNOWN], None)


def test_named_ratio_within_limit_fails():
    with pytest.raises(AssertionError):
        accept.known_issue([ratio_failure(NAMED, accept.BER_RATIO_MAX)], NAMED)


def test_named_ratio_twice_fails():
    with pytest.raises(AssertionError):
        accept.known_issue([KNOWN, KNOWN], NAMED)


@pytest.mark.parametrize("name", list(OTHERS))
def test_other_failure_alone_fails(name):
    with pytest.raises(AssertionError, match="INR|erased|counters|port"):
        accept.known_issue([OTHERS[name]], NAMED)


@pytest.mark.parametrize("name", list(OTHERS))
@pytest.mark.parametrize("order", ["known_first", "known_last"])
def test_other_failure_beside_named_ratio_fails(name, order):
    failures = [KNOWN, OTHERS[name]] if order == "known_first" else [OTHERS[name], KNOWN]
    with pytest.raises(AssertionError) as raised:
        accept.known_issue(failures, NAMED)
    assert OTHERS[name]["text"] in str(raised.value) and KNOWN["text"] in str(raised.value)


def fake_run(record_failures, passed, ending):
    """A stand-in for run_top that writes the record as run_accuracy does and fails unless passed."""
    def run_top(module, folder, testcase, seed, extra_env):
        if record_failures is not None:
            with open(extra_env[accept.RECORD_VARIABLE], "w") as record:
                json.dump(record_failures, record)
        if not passed:
            raise ending(f"failed: {testcase}")
    return run_top


def outcome(monkeypatch, tmp_path, testcase, record_failures, passed=False, ending=SystemExit):
    """How run_accuracy_test ends on a run with the given record, caught here so that a wrong
    expected failure fails this test instead of being reported as one."""
    monkeypatch.setattr(accept, "run_top", fake_run(record_failures, passed, ending))
    try:
        accept.run_accuracy_test(testcase, 0, tmp_path)
    except pytest.xfail.Exception as known:
        return "known issue", str(known)
    except (AssertionError, SystemExit) as error:
        return "failed", str(error)
    return "passed", ""


@pytest.mark.parametrize("ending", [SystemExit, AssertionError])
def test_wrapper_reports_named_ratio_as_expected_failure(monkeypatch, tmp_path, ending):
    result, text = outcome(monkeypatch, tmp_path, "irc_accuracy_64qam", [KNOWN], ending=ending)
    assert result == "known issue" and "1.318" in text


def test_wrapper_passes_a_clean_run(monkeypatch, tmp_path):
    assert outcome(monkeypatch, tmp_path, "irc_accuracy_64qam", [], passed=True)[0] == "passed"


@pytest.mark.parametrize("name", list(OTHERS))
@pytest.mark.parametrize("ending", [SystemExit, AssertionError])
def test_wrapper_fails_other_failure_beside_named_ratio(monkeypatch, tmp_path, name, ending):
    result, text = outcome(monkeypatch, tmp_path, "irc_accuracy_64qam", [KNOWN, OTHERS[name]], ending=ending)
    assert result == "failed" and OTHERS[name]["text"] in text


@pytest.mark.parametrize("testcase", ["irc_accuracy_16qam", "irc_accuracy_256qam"])
def test_wrapper_fails_named_ratio_in_another_test(monkeypatch, tmp_path, testcase):
    assert outcome(monkeypatch, tmp_path, testcase, [KNOWN])[0] == "failed"


@pytest.mark.parametrize("record_failures", [None, []], ids=["no_record", "empty_record"])
def test_wrapper_fails_a_failed_run_without_failures_recorded(monkeypatch, tmp_path, record_failures):
    result, text = outcome(monkeypatch, tmp_path, "irc_accuracy_64qam", record_failures)
    assert result == "failed" and "failed: irc_accuracy_64qam" in text
