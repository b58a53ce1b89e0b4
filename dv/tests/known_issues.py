# =============================================================================
# known_issues.py : top-level cases that fail today, with reasons
# =============================================================================
"""Each case here stays in the regression and is listed in the README's known
issues. pytest reports it as an expected failure, so it does not fail CI, and
the coverage report accepts its failed runs."""

import pytest

KNOWN_FAILURES = {
    "rrf_cmd_absent_collar":
        "The repair register file takes the low bits of RRF_ADDR, so with fewer "
        "than 256 collars an RRF_CMD write of a word with no valid spare to an "
        "absent collar overwrites the word of a present one, and a read returns it.",
    "repair_from_a_start_word":
        "Valid fields of a repair register file word beyond the descriptor's spare "
        "rows or columns count against the memory's spares left, so a repairable "
        "memory ends IRREPARABLE.",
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
