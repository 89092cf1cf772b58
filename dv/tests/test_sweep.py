import pytest

from top_runner import run_top

# (build, operating point, seed); the seed modulo 3 picks the smallest age cap, the largest
# or one drawn between them
RUNS = [("small", 0, 3), ("small", 1, 4), ("small", 2, 5), ("small", 3, 7),
        ("small", 0, 8), ("small", 3, 6),
        ("large", 0, 10), ("large", 1, 9), ("large", 3, 11)]


@pytest.mark.parametrize("build,point,seed", RUNS,
                         ids=[f"{b}-point{p}-seed{s}" for b, p, s in RUNS])
def test_progress_sweep(build, point, seed):
    run_top(f"SweepPoint{point}", build, "sweep_tests", seed=seed)
