import pytest

import kal_sim

SEED_PROPERTY = "kal_replayed_runs"


class ReplayCount:
    """Counts the runs of the KAL_SEED seed over the session, on the controller when pytest-xdist is in use."""

    def __init__(self):
        self.ran = 0
        self.passed_over = 0
        self.message = None

    def pytest_runtest_logreport(self, report):
        if report.when != "call":
            return
        for name, value in report.user_properties:
            if name == SEED_PROPERTY:
                self.ran += value
                self.passed_over += not value

    def pytest_sessionfinish(self, session):
        # A mistyped seed would skip every node, so a replay in which no run took the seed fails.
        if hasattr(session.config, "workerinput") or self.ran or not self.passed_over:
            return
        self.message = f"KAL_SEED={kal_sim.REPLAY_SEED} matched no run of the {self.passed_over} selected tests"
        session.exitstatus = pytest.ExitCode.TESTS_FAILED

    def pytest_terminal_summary(self, terminalreporter):
        if self.message:
            terminalreporter.write_line(self.message, red=True, bold=True)


def run_top(test_module, name):
    """Runs one cocotb test of a top-level test module on kal_top."""
    if not (kal_sim.REPO / "rtl" / "kal_top.f").exists():
        pytest.fail("rtl/kal_top.f is missing, so the top-level tests cannot run")
    kal_sim.run("top", "kal_top", test_module, filelists=["kal_top"], test_filter=rf"\.{name}$")


def pytest_configure(config):
    config.addinivalue_line("markers", "top: top-level tests of kal_top")
    if kal_sim.REPLAY_SEED and not config.pluginmanager.has_plugin("kal_replay"):
        config.pluginmanager.register(ReplayCount(), "kal_replay")


@pytest.fixture(autouse=True)
def simulation_seeds(request):
    """Names the running node for the replay command."""
    path = request.config.rootpath / request.node.nodeid.split("::", 1)[0]
    where = path.relative_to(kal_sim.REPO) if path.is_relative_to(kal_sim.REPO) else path
    kal_sim.node.update(id=f"{where}::{request.node.nodeid.split('::', 1)[1]}", seeds=[], ran=[])


@pytest.hookimpl(wrapper=True)
def pytest_runtest_call(item):
    result = yield
    seeds, ran = kal_sim.node["seeds"], kal_sim.node["ran"]
    if not kal_sim.REPLAY_SEED or not seeds:
        return result
    item.user_properties.append((SEED_PROPERTY, len(ran)))
    if not ran:
        pytest.skip(f"KAL_SEED={kal_sim.REPLAY_SEED} is none of this test's seeds {seeds}")
    return result
