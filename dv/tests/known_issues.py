# =============================================================================
# known_issues.py : top-level cases that fail today, with reasons
# =============================================================================
"""Each case here stays in the regression and is listed in the README's known
issues. pytest reports it as an expected failure, so it does not fail CI, and
the coverage report accepts its failed runs."""

import pytest

KNOWN_FAILURES = {
}


def reason(case):
    """The reason a case, or one of its seed runs (case_<seed>), is known to fail."""
    for name, text in KNOWN_FAILURES.items():
        if case == name or (case.startswith(name + "_") and case[len(name) + 1:].isdigit()):
            return text
    return None


def param(case):
    """A parametrize entry for case, marked as an expected failure if listed."""
    text = reason(case)
    if text is None:
        return case
    return pytest.param(case, marks=pytest.mark.xfail(reason=text, strict=False))


def xfail(case):
    """A decorator marking a test function as an expected failure."""
    return pytest.mark.xfail(reason=KNOWN_FAILURES[case], strict=False)
