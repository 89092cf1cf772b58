import re
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
sys.path.insert(0, str(DV))

KNOWN_ISSUES = DV.parent / "doc" / "known_issues.rst"


def _known_failures():
    """Test ids listed in the "Failing tests" section of doc/known_issues.rst, with their line id."""
    text = KNOWN_ISSUES.read_text()
    section = text.split("Failing tests\n-------------", 1)
    if len(section) < 2:
        return {}
    body = re.split(r"\n[^\n]+\n-{4,}\n", section[1], maxsplit=1)[0]
    found = {}
    for issue, test in re.findall(r"\* - (K\d+)\n\s+- ``(test_[^`]+)``", body):
        found[test] = issue
    return found


def pytest_collection_modifyitems(config, items):
    known = _known_failures()
    for item in items:
        issue = known.get(item.name)
        if issue:
            item.add_marker(pytest.mark.xfail(reason=f"known issue {issue} in doc/known_issues.rst",
                                              strict=False))
