# =============================================================================
# conftest.py : job slots and load-build tests
# =============================================================================

import os

import hmb_env

# The pair and fuse cut tests need a 256-collar model with its SRAM models,
# the sweep build, so they run under make test-load and not in the regression.
if os.environ.get("HMB_LOAD_TESTS") != "1":
    collect_ignore = ["test_pairs.py", "test_fuse_cut.py"]


def pytest_configure(config):
    # Worker processes inherit the slots through MAKEFLAGS
    hmb_env.share_job_server()
