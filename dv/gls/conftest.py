# kal_gls puts the test and model folders on the path, so it is imported first.
import kal_gls  # noqa: F401
from kal_pytest import pytest_configure, pytest_runtest_call, simulation_seeds  # noqa: F401
