import pytest

from top_runner import run_top


def test_progress_poll_written_line():
    run_top("PollWrittenLine", "small", "progress_tests")


def test_progress_alternating_overwrites():
    run_top("AlternatingOverwrites", "small", "progress_tests")


@pytest.mark.parametrize("kind", ["update", "retrain"])
def test_progress_derated_hold(kind):
    run_top("DeratedHold" if kind == "update" else "DeratedRetrain", "small", "progress_tests")


@pytest.mark.parametrize("kind", ["update", "switch"])
def test_progress_hold_resume(kind):
    run_top(f"HoldResume{kind.capitalize()}", "small", "progress_tests")


def test_progress_partial_write_reads():
    run_top("PartialWriteReads", "small", "progress_tests")
