import pytest

from env.aging import PhyHolds
from top_runner import run_top


@pytest.mark.parametrize("kind", ["update", "retrain"])
def test_hold_span(kind):
    run_top(f"HoldSpan{kind.capitalize()}", "small", "span_tests")


def test_hold_span_large():
    run_top("HoldSpanUpdate", "large", "span_tests")


class ScriptedPhy:
    """The request records of a PHY model, driven from a list of (kind, request, fall)
    holds, with a fall of None for a request that a reset clears in cycle `reset`."""

    def __init__(self, holds, reset=None):
        self.holds = holds
        self.reset = reset
        self.cycle = 0
        self._requests = {}
        self.grant_log = []

    def step(self):
        self.cycle += 1
        cycle = self.cycle
        if cycle == self.reset:
            self._requests = {}
        for kind, request, fall in self.holds:
            if cycle == request:
                self._requests[kind] = {"request": request, "grant": request + 3}
            elif cycle == fall:
                del self._requests[kind]
                self.grant_log.append({"kind": kind, "request": request,
                                       "grant": request + 3, "fall": fall})


@pytest.mark.parametrize("phy_first", [True, False])
def test_aging_hold_span(phy_first):
    phy = ScriptedPhy([("update", 10, 40), ("retrain", 35, 60), ("update", 100, 130),
                       ("update", 150, None), ("retrain", 200, None)], reset=170)
    holds = PhyHolds([phy])
    for _ in range(300):
        if phy_first:
            phy.step()
            holds.sample()
        else:
            holds.sample()
            phy.step()
    assert holds.of(0, 301) == [(10, 60), (100, 130), (150, 170), (200, 301)]
