# Shared cocotb runner

import contextlib
import fcntl
import hashlib
import importlib
import json
import os
import subprocess
import sys
import time
import zlib
from dataclasses import dataclass, field
from pathlib import Path
from xml.etree import ElementTree

import cocotb
import cocotb_tools.runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[1]
BUILD_ROOT = Path(os.environ.get("SIM_BUILD_ROOT") or ROOT / "build" / "sim").resolve()
TIMESCALE = ("1ns", "1ps")

COVERAGE_DIR = Path(os.environ.get("COVERAGE_DIR") or BUILD_ROOT.parent / "coverage").resolve()

# Verilator warnings that make lint already reports on the RTL
LINT_COVERED = ["-Wno-lint", "-Wno-style"]

# Count lines, branches and cover properties, but not toggles, which would track every memory bit.
# Line coverage puts a counter into every function, so a function called under $past in an
# assertion gets a side effect and Verilator warns. Only the count is affected, so coverage builds
# turn that warning off.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "-Wno-SIDEEFFECT"]


class SimulationError(AssertionError):
    pass


@dataclass
class Build:
    toplevel: str
    simulator: str
    directory: Path
    key: str
    runner: object = field(repr=False)
    waves: bool = False


_builds: dict[str, Build] = {}
_versions: dict[str, str] = {}


def simulator() -> str:
    return os.environ.get("SIM", "verilator").strip().lower() or "verilator"


def four_state_simulator() -> str:
    """Name of the four-state simulator, as SIM takes it."""
    return _backend().FOUR_STATE_SIMULATOR


def coverage_enabled() -> bool:
    return os.environ.get("COVERAGE", "0") not in ("", "0")


def jobs() -> int:
    return max(1, int(os.environ.get("SIM_JOBS", "2")))


def default_seed(*words: str) -> int:
    """Fixed seed per test, unless SEED overrides it."""
    if os.environ.get("SEED"):
        return int(os.environ["SEED"])
    return zlib.crc32("/".join(words).encode()) % 1_000_000 + 1


def read_filelist(filelist: str | os.PathLike) -> tuple[list[Path], dict[str, str], list[Path]]:
    """Read a file list with paths relative to the repository root."""
    path = _resolve(filelist)
    sources: list[Path] = []
    defines: dict[str, str] = {}
    includes: list[Path] = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("//")[0].split("#")[0].strip()
        if not line:
            continue
        for word in line.split():
            if word.startswith("+define+"):
                for item in word[len("+define+"):].split("+"):
                    name, _, value = item.partition("=")
                    defines[name] = value or "1"
            elif word.startswith("+incdir+"):
                includes += [_resolve(item) for item in word[len("+incdir+"):].split("+")]
            elif word.startswith(("-", "+")):
                raise ValueError(f"{path}:{number}: unsupported option {word}")
            else:
                sources.append(_resolve(word))
    return sources, defines, includes


def build(
    toplevel: str,
    sources=(),
    filelist=None,
    build_dir=None,
    defines=None,
    parameters=None,
    includes=(),
    build_args=(),
    waves: bool = False,
) -> Build:
    """Build a simulation image once per key and return it."""
    all_sources: list[Path] = []
    all_defines: dict[str, str] = {}
    all_includes: list[Path] = []
    if filelist is not None:
        all_sources, all_defines, all_includes = read_filelist(filelist)
    all_sources += [_resolve(source) for source in sources]
    all_defines.update({name: str(value) for name, value in (defines or {}).items()})
    all_includes += [_resolve(include) for include in includes]
    parameters = {name: str(value) for name, value in (parameters or {}).items()}
    waves = waves or os.environ.get("WAVES", "0") not in ("", "0")
    name = simulator()

    missing = [str(source) for source in all_sources if not source.is_file()]
    if missing:
        raise SimulationError("missing sources: " + " ".join(missing))

    # Extra build arguments are Verilator options
    args: list[str] = []
    if name == "verilator":
        args = ["--assert", "-Wall", *LINT_COVERED, "--x-assign", "unique", "--x-initial", "unique", *build_args]
        if coverage_enabled():
            args += COVERAGE_ARGS
    elif coverage_enabled():
        print(f"sim: no coverage from {toplevel} under {name}, which counts none", flush=True)

    # Key the image on everything that goes into it
    recipe = {
        "simulator": name,
        "version": _version(name),
        "cocotb": cocotb.__version__,
        "toplevel": toplevel,
        "sources": [[str(source), _digest(source)] for source in all_sources],
        "headers": [[str(header), _digest(header)] for header in _headers(all_includes)],
        "defines": all_defines,
        "includes": [str(include) for include in all_includes],
        "parameters": parameters,
        "args": args,
        "waves": waves,
    }
    key = hashlib.sha256(json.dumps(recipe, sort_keys=True).encode()).hexdigest()[:16]
    if key in _builds:
        return _builds[key]

    label = Path(build_dir).name if build_dir else toplevel
    directory = BUILD_ROOT / f"{label}-{name}-{key}"
    runner = _runner(name)

    # Serialize builds of one key between processes
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    waited_from = time.time()
    with open(BUILD_ROOT / f".{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = directory / "image.key"
        failed = directory / "build.failed"
        log = directory / "build.log"

        # Take over a failure of the build this process waited for, rather than repeat it for every test
        if failed.is_file() and failed.stat().st_mtime >= waited_from:
            raise SimulationError(f"build of {toplevel} failed in another process, log {log}:\n{_tail(log)}")

        if stamp.is_file() and stamp.read_text().strip() == key:
            print(f"sim: reusing {toplevel} image in {_show(directory)}", flush=True)
            runner.build_dir = directory
        else:
            print(f"sim: building {toplevel} with {name} in {_show(directory)}", flush=True)
            directory.mkdir(parents=True, exist_ok=True)
            (directory / "recipe.json").write_text(json.dumps(recipe, indent=1, sort_keys=True))
            failed.unlink(missing_ok=True)
            cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs()
            try:
                runner.build(
                    sources=all_sources,
                    includes=all_includes,
                    defines=all_defines,
                    parameters=parameters,
                    build_args=args,
                    hdl_toplevel=toplevel,
                    build_dir=directory,
                    always=True,
                    timescale=TIMESCALE,
                    waves=waves,
                    log_file=log,
                )
            except (RuntimeError, SystemExit, OSError) as error:
                failed.write_text(f"{error}\n")
                raise SimulationError(f"build of {toplevel} failed ({error}), log {log}:\n{_tail(log)}") from None
            stamp.write_text(key + "\n")

    image = Build(toplevel, name, directory, key, runner, waves)
    _builds[key] = image
    return image


def run(
    image: Build,
    test_module: str,
    testcase=None,
    seed: int | None = None,
    extra_env=None,
    plusargs=(),
    test_dir=None,
) -> Path:
    """Run cocotb tests on a built image and raise unless all of them passed."""
    module_name = _import_name(test_module)
    cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
    if seed is None:
        seed = default_seed(module_name, *cases)
    seed = int(seed)
    if seed <= 0:
        raise ValueError("seed must be positive")

    label = module_name + ("-" + "-".join(cases) if cases else "")
    if test_dir is None:
        test_dir = image.directory / "runs" / f"{label}-seed{seed}"
    test_dir = Path(test_dir).resolve()
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    log = test_dir / "sim.log"
    coverage = COVERAGE_DIR / f"{image.directory.name}-{test_dir.name}.dat"
    with _claim(test_dir, label):
        results.unlink(missing_ok=True)
        coverage.unlink(missing_ok=True)

        # Start every register and memory from a random value
        args: list[str] = []
        plus = list(plusargs)
        if image.simulator == "verilator":
            plus += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            if coverage_enabled():
                COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
                plus.append(f"+verilator+coverage+file+{coverage}")
        else:
            args += image.runner.seed_args(seed)

        # Keep cocotb from reading COVERAGE as its own switch for Python coverage
        env = {"COCOTB_USER_COVERAGE": "0", **{name: str(value) for name, value in (extra_env or {}).items()}}

        print(f"sim: running {label} on {image.toplevel} with {image.simulator}, seed {seed}", flush=True)
        failure = None
        try:
            image.runner.test(
                test_module=module_name,
                hdl_toplevel=image.toplevel,
                hdl_toplevel_lang="verilog",
                testcase=cases or None,
                seed=seed,
                test_args=args,
                plusargs=plus,
                extra_env=env,
                build_dir=image.directory,
                test_dir=test_dir,
                results_xml=str(results),
                waves=image.waves,
                timescale=TIMESCALE,
                log_file=log,
            )
        except (RuntimeError, SystemExit) as error:
            failure = f"simulator ended with {error!r}"
        ran, failed = _read_results(results)

    if ran == 0 and failure is None:
        failure = "no test ran"
    if failed:
        failure = "failed: " + ", ".join(failed) + (f" ({failure})" if failure else "")
    if failure:
        raise SimulationError(f"{label} on {image.toplevel}: {failure}, log {log}:\n{_tail(log)}")
    print(f"sim: {label} passed {ran} test(s)", flush=True)
    return results


@contextlib.contextmanager
def _claim(test_dir: Path, label: str):
    # Fail a second process that gets the same run folder, since the two would mix logs, results and coverage
    with open(test_dir / ".claim", "w") as claim:
        try:
            fcntl.flock(claim, fcntl.LOCK_EX | fcntl.LOCK_NB)
        except BlockingIOError:
            raise SimulationError(f"{label}: run folder {_show(test_dir)} is in use by another test") from None
        yield


def _read_results(results: Path) -> tuple[int, list[str]]:
    if not results.is_file():
        return 0, []
    try:
        root = ElementTree.parse(results).getroot()
    except ElementTree.ParseError:
        return 0, [f"unreadable {results.name}"]
    ran = 0
    failed = []
    for case in root.iter("testcase"):
        ran += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name", "?"))
    return ran, failed


def _runner(name: str):
    if name == "verilator":
        return cocotb_runner.get_runner("verilator")

    return _backend().get_runner(name)


def _backend():
    # Other simulators come from the tool folder
    tools = str(ROOT / "tools")
    if tools not in sys.path:
        sys.path.insert(0, tools)
    return importlib.import_module("sim_backend")


def _version(name: str) -> str:
    if name not in _versions:
        if name == "verilator":
            command = ["verilator", "--version"]
        else:
            command = _runner(name).version_command()
        try:
            _versions[name] = subprocess.run(command, capture_output=True, text=True, check=True).stdout.strip()
        except (OSError, subprocess.CalledProcessError) as error:
            raise SimulationError(f"simulator {name} is not usable: {error}") from None
    return _versions[name]


def _import_name(test_module: str) -> str:
    # Accept a module name or the path of a test file
    if test_module.endswith(".py"):
        path = Path(test_module).resolve()
        if str(path.parent) not in sys.path:
            sys.path.insert(0, str(path.parent))
        return path.stem
    return test_module


def _resolve(path) -> Path:
    path = Path(path)
    return (path if path.is_absolute() else ROOT / path).resolve()


def _digest(path: Path) -> str:
    return hashlib.sha256(path.read_bytes()).hexdigest()


def _headers(includes: list[Path]) -> list[Path]:
    headers = []
    for include in includes:
        headers += sorted(include.glob("*.svh")) + sorted(include.glob("*.vh"))
    return headers


def _show(path: Path) -> str:
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def _tail(log: Path, lines: int = 40) -> str:
    if not log.is_file():
        return "(no log)"
    return "\n".join(log.read_text(errors="replace").splitlines()[-lines:])
