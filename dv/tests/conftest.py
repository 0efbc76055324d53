from kal_pytest import pytest_configure, pytest_runtest_call, simulation_seeds  # noqa: F401
