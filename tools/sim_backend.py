# cocotb backend for Poppy

import shutil
from pathlib import Path

import cocotb_tools.config
from cocotb_tools.runner import Runner, Verilog, VerilatorControlFile

# The simulator that starts every register unknown, for tests that must run in four states
FOUR_STATE_SIMULATOR = "poppy"


class Poppy(Runner):
    supported_gpi_interfaces = {"verilog": ["vpi"]}

    def _simulator_in_path(self) -> None:
        if shutil.which("poppy") is None:
            raise SystemExit("ERROR: poppy executable not found")

    def _get_include_options(self, includes):
        return [f"+incdir+{include}" for include in includes]

    def _get_define_options(self, defines):
        return [f"+define+{name}={value}" for name, value in defines.items()]

    def _get_parameter_options(self, parameters):
        return [f"-G{name}={value}" for name, value in parameters.items()]

    @property
    def command_file(self) -> Path:
        return self.build_dir / "sources.f"

    def version_command(self) -> list[str]:
        return ["poppy", "--version"]

    def seed_args(self, seed: int) -> list[str]:
        return ["--seed", str(seed)]

    def _build_command(self):
        if self.hdl_toplevel is None:
            raise ValueError("Poppy needs hdl_toplevel")
        # Verilator waiver files are left out
        sources = [source for source in self._sources + self._verilog_sources if source.tag is not VerilatorControlFile]
        for source in sources:
            if source.tag is not Verilog:
                raise ValueError(f"Poppy reads Verilog only, not {source.value}")

        # Poppy compiles at run time, so the build writes the argument file and elaborates once
        timescale = "{}/{}".format(*(self.timescale or ("1ns", "1ps")))
        words = (
            ["--top", self.hdl_toplevel, "--timescale", timescale]
            + self._get_define_options(self.defines)
            + self._get_include_options(self.includes)
            + self._get_parameter_options(self.parameters)
            + [arg.value for arg in self._build_args]
            + [str(source.value) for source in sources]
        )
        self.command_file.write_text("\n".join(words) + "\n")
        return [["poppy", "elab", "-f", str(self.command_file)]]

    def _test_command(self):
        if self.pre_cmd is not None:
            raise RuntimeError("pre_cmd is not supported on Poppy")
        vpi = cocotb_tools.config.lib_name_path("vpi", "icarus")
        waves = ["-vcd", "dump.vcd"] if self.waves else []
        return [
            ["poppy", "sim", "-f", str(self.command_file), "--cache", str(self.build_dir / "cache"), "-vpi", str(vpi)]
            + waves
            + self.test_args
            + self.plusargs
        ]

    def _waves_file(self):
        return "dump.vcd"


def get_runner(name: str) -> Runner:
    if name == "poppy":
        return Poppy()
    raise ValueError(f"unknown simulator {name}; choose verilator or poppy")
