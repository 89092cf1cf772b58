from top_runner import run_top


def test_forward_sources():
    run_top("ForwardSources", "large", "outcome_tests")
