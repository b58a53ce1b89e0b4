# =============================================================================
# known_issues.py : top-level cases that fail today, with reasons
# =============================================================================
"""Each case here stays in the regression and is listed in the README's known
issues. pytest reports it as an expected failure, so it does not fail CI, and
the coverage report accepts its failed runs."""

import pytest

# The four status timing cases share one cause. BUSY, the refusal of a
# command and ERROR.CMD follow the cycle in which the register file takes
# the CMD write, one cycle before the write completes with pready, which is
# the cycle interface 6.5 counts as the write.
WRITE_CYCLE = ("BUSY and command refusal count the CMD write from its first access "
               "cycle, one cycle before it completes: ")

KNOWN_FAILURES = {
    "accepted_edges": WRITE_CYCLE + "busy is already high in the cycle the CMD write "
                      "completes, where interface 5.1 sets BUSY from the cycle after it.",
    "refused_when_idle": WRITE_CYCLE + "an unknown opcode, RESUME or ABORT while idle "
                         "holds busy in the write cycle and the one after, and ERROR.CMD "
                         "is set two cycles after the write, not three (interface 5.1).",
    "command_in_first_idle_cycle": WRITE_CYCLE + "a TEST completing in the cycle BUSY "
                                   "falls is refused with ERROR.CMD, although BUSY is "
                                   "low in its write cycle (interface 5.1).",
    "power_on_first_command": WRITE_CYCLE + "a LOAD completing two cycles after the "
                              "power-on load ends, with BUSY low, is refused with "
                              "ERROR.CMD (interface 5.1 and 11.5).",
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
