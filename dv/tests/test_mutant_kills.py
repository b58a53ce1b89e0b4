# =============================================================================
# test_mutant_kills.py : top-level checks written against surviving mutants
# =============================================================================


import random

import cocotb
import pytest

import hmb_env
from hmb_env import REG, powered

WATCHDOG_US = 2000


# =============================================================================
# Shared steps
# =============================================================================
def byte_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


# =============================================================================
# 1 ENABLE byte strobes
# =============================================================================
@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def enable_write_mask(dut):
    """ENABLE words written with random data and byte strobes read back as
    the bytes written over the bytes kept, with no bit beyond NC."""
    env = await powered(dut)
    rng = random.Random(3)
    present = [sum(1 << b for b in range(32) if 32 * word + b < env.nc) for word in range(8)]
    expected = [0] * 8
    failures = []

    patterns = [(0xFFFFFFFF, 0xF), (0x00000000, 0xF), (0xA5A5A5A5, 0x5), (0x5A5A5A5A, 0xA),
                (0x00FF00FF, 0x3), (0x0000FFFF, 0xC)]
    patterns += [(rng.getrandbits(32), rng.randrange(1, 16)) for _ in range(24)]
    for step, (data, strb) in enumerate(patterns):
        word = step % 2 if step < 6 else rng.randrange(8)
        await env.write(REG["ENABLE"] + 4 * word, data, strb=strb)
        mask = byte_mask(strb)
        expected[word] = ((expected[word] & ~mask) | (data & mask)) & present[word]
        got = await env.read(REG["ENABLE"] + 4 * word)
        if got != expected[word]:
            failures.append("ENABLE[%d] reads %#010x after writing %#010x with pstrb %#x, "
                            "expected %#010x" % (word, got, data, strb, expected[word]))

    for word in range(8):
        got = await env.read(REG["ENABLE"] + 4 * word)
        if got != expected[word]:
            failures.append("ENABLE[%d] reads %#010x at the end, expected %#010x" % (
                word, got, expected[word]))
    assert not failures, "\n".join(failures[:20])
    hmb_env.export_coverage("enable_write_mask")


# =============================================================================
# Runner
# =============================================================================
TESTS = [
    "enable_write_mask",
]


@pytest.fixture(scope="module")
def results(request):
    return hmb_env.top_results(request, __name__)


@pytest.mark.parametrize("testcase", TESTS)
def test_mutant_kills(results, testcase):
    hmb_env.check_top_case(results, testcase)
