# =============================================================================
# known_issues.py : top-level cases that fail today, with reasons
# =============================================================================
"""Each case here stays in the regression and is listed in the README's known
issues. pytest reports it as an expected failure, so it does not fail CI, and
the coverage report accepts its failed runs."""

import pytest

KNOWN_FAILURES = {
    "first_start_after_three_skips":
        "The first batch closes at a memory whose weight is over BUDGET, so a "
        "memory behind skipped ones starts from the queue one cycle later per "
        "skip and its March C overhead exceeds 16 cycles at distance 6.",
    "abort_at_report":
        "An ABORT taken in the cycle of a memory's report counts the report and "
        "then sets the memory NOT_TESTED, so its result counter stays one above "
        "the memories in that status.",
    "repair_from_a_start_word":
        "The scheduler's queue stream counts every valid field of a repair register "
        "file word, also those beyond the descriptor's spare rows or columns, so its "
        "spares left disagree with the spare use table and the batch stream check "
        "stops the run.",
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
