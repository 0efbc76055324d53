import json
import os
import subprocess
import sys
import tempfile
from pathlib import Path

from cocotb_tools.runner import get_runner, Verilator

REPO = Path(__file__).resolve().parents[2]
GLS_DIR = REPO / "dv" / "gls"
for path in (REPO / "dv" / "tests", REPO / "dv" / "model", GLS_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import kal_sim  # noqa: E402

SEED = 31
CONTROL_FILE = GLS_DIR / "kal_gls.vlt"
LINT_WAIVERS = REPO / "rtl" / "kal_lint.vlt"
NETLIST_SUFFIX = "_flat.v"

# Icarus takes the PDK cell models without their timing checks.
ICARUS_ARGS = ["-gno-specify"]

# Generated functions are split, because g++ took over 8 GB to parse one 1.4 MB function of the kal_rrec netlist.
VERILATOR_ARGS = ["--output-split-cfuncs", "5000"]

# Instance of each unit in kal_top
INSTANCES = {
    "kal_regs": "kal_top.u_regs",
    "kal_jobq": "kal_top.u_jobq",
    "kal_llr_in": "kal_top.u_llr_in",
    "kal_rrec": "kal_top.u_rrec",
    "kal_cons": "kal_top.u_cons",
    "kal_srch": "kal_top.u_srch",
    "kal_enc": "kal_top.u_enc",
    "kal_core": "kal_top.u_core",
    "kal_dec": "kal_top.u_core.u_dec",
    "kal_tree": "kal_top.u_core.u_tree",
    "kal_leaf": "kal_top.u_core.u_leaf",
    "kal_sort": "kal_top.u_core.u_sort",
    "kal_list": "kal_top.u_core.u_list",
}


class PortsOnlyVerilator(Verilator):
    """Verilator build that makes only the ports named in the control file public, because --public-flat-rw on a
    netlist keeps every gate net and takes far longer to build."""

    def __init__(self, jobs):
        super().__init__()
        self.jobs = jobs

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        make = commands[1]
        make[make.index("-j") + 1] = str(self.jobs)
        return commands


def run_netlist(top, test_module, sources, build_dir, label, simulator="verilator", jobs=None, build_args=(),
                extra_env=None):
    """Build sources in build_dir and run the cocotb tests of test_module on them with kal_sim.run, which fails
    unless one ran and none failed, keeps the seed in its own folder and prints its replay command. Returns the log.

    On Verilator, jobs selects the ports-only build with that many compile jobs.
    """
    missing = [str(source) for source in sources if not Path(source).exists()]
    if missing:
        raise FileNotFoundError(f"{label}: missing {', '.join(missing)}")

    def builder():
        if simulator == "icarus":
            runner = get_runner("icarus")
            args = ICARUS_ARGS + list(build_args)
        else:
            runner = PortsOnlyVerilator(jobs) if jobs else get_runner("verilator")
            args = kal_sim.BUILD_ARGS + VERILATOR_ARGS + list(build_args)
        runner.build(
            sources=list(sources),
            hdl_toplevel=top,
            build_args=args,
            build_dir=build_dir,
            timescale=kal_sim.TIMESCALE,
            log_file=build_dir / "build.log",
        )
        return runner, build_dir

    # The make targets pass the netlists and build folder in KAL_GLS_ variables, so the replay sets them too.
    replay_env = {name: value for name, value in os.environ.items() if name.startswith("KAL_GLS_")}
    return kal_sim.run(label, top, test_module, seed=SEED, extra_env=extra_env, builder=builder,
                       replay_env=replay_env)


def parameters(top, scopes, sources=None):
    """Values of the parameters of each instance in scopes, elaborated by slang from sources, or from rtl/<top>.f
    when sources is None."""
    files = ["-f", f"rtl/{top}.f"] if sources is None else list(map(str, sources))
    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder) / "ast.json"
        command = ["slang", "-q", "--top", top, *map(str, kal_sim.MACRO_MODELS), *files, "--ast-json", str(out)]
        for scope in scopes:
            command += ["--ast-json-scope", scope]
        subprocess.run(command, check=True, cwd=REPO)
        # One object per scope, separated by commas
        instances = json.loads(f"[{out.read_text()}]")
    if len(instances) != len(scopes):
        raise RuntimeError(f"slang dumped {len(instances)} of the scopes {' '.join(scopes)}")
    return [{member["name"]: member["value"] for member in instance["body"]["members"]
             if member.get("kind") == "Parameter" and not member["isLocal"]} for instance in instances]


def check_parameters(units):
    """Fails unless kal_top instantiates each unit with the parameter values the unit netlist was built at, which
    are its defaults. A netlist has no parameters left, so the build would not see a difference."""
    in_top = parameters("kal_top", [INSTANCES[unit] for unit in units])
    for unit, values in zip(units, in_top):
        defaults = parameters(unit, [unit])[0]
        if values != defaults:
            raise ValueError(f"{INSTANCES[unit]} has parameters {values}, the {unit} netlist {defaults}")


def check_wrapper_parameters(top, instance, unit, sources):
    """Fails unless the testbench wrapper top instantiates unit, at instance, with the unit's default parameter values,
    at which its netlist was built."""
    in_wrapper = parameters(top, [instance], sources)[0]
    defaults = parameters(unit, [unit], sources)[0]
    if in_wrapper != defaults:
        raise ValueError(f"{instance} has parameters {in_wrapper}, the {unit} netlist {defaults}")


def rtl_with_netlists(top, units, netlist_dir):
    """Sources of top from its file list, with each unit's own RTL file replaced by its flat unit netlist.

    The unit's submodules stay in the list and are left unused by the build, because the netlist holds them.
    """
    rtl = kal_sim.read_filelist(top)
    names = {source.stem for source in rtl}
    unknown = [unit for unit in units if unit not in names]
    if unknown:
        raise ValueError(f"not modules of {top}: {' '.join(unknown)}")
    kept = [source for source in rtl if source.stem not in units]
    return kept + [netlist_dir / f"{unit}{NETLIST_SUFFIX}" for unit in units]
