# =============================================================================
# conftest.py : job slots shared by the test processes
# =============================================================================

import hmb_env


def pytest_configure(config):
    # Worker processes inherit the slots through MAKEFLAGS
    hmb_env.share_job_server()
