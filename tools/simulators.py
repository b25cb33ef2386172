"""Simulator command lines for dv/run_tests.py and dv/mutate.py."""

import hashlib
import os

# the team simulator runs first, and alone for mutants
TEAM = "poppy"

VERILATOR_OPTIONS = [
    "--binary",
    "--assert",
    "--timing",
    "-Wno-fatal",
    "-O2",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    # the reference model's classes take the C++ compiler an hour at -Os and minutes at -O0
    "-MAKEFLAGS",
    "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]


def source_arguments(sources, include_dirs, defines):
    arguments = []
    for directory in include_dirs:
        arguments.append("+incdir+" + directory)
    for define in defines:
        arguments.append("+define+" + define)
    return arguments + list(sources)


class Poppy:
    name = "poppy"
    executable = "poppy"

    def build(self, sources, include_dirs, defines, top, work_dir, jobs):
        # elaborate alone first, so a build error is told apart from a failed run
        return [
            "poppy", "sim", "--lint-only", "--top", top,
            "--cache", os.path.join(work_dir, "cache"),
        ] + source_arguments(sources, include_dirs, defines)

    def run(self, sources, include_dirs, defines, top, work_dir, seed, plusargs, random_init):
        command = [
            "poppy", "sim", "--top", top, "--seed", str(seed),
            "--cache", os.path.join(work_dir, "cache"),
        ]
        if random_init is not None:
            if random_init:
                command += ["--two-state=random:%d" % seed, "--two-state-module", random_init]
            else:
                command += ["-initreg", "random:%d" % seed]
        command += source_arguments(sources, include_dirs, defines)
        return command + ["+seed=%d" % seed] + list(plusargs)


class Verilator:
    name = "verilator"
    executable = "verilator"

    def build(self, sources, include_dirs, defines, top, work_dir, jobs):
        return [
            "verilator", *VERILATOR_OPTIONS, "-j", str(jobs), "--top-module", top,
            "-Mdir", os.path.join(work_dir, "obj"), "-o", "simulation",
        ] + source_arguments(sources, include_dirs, defines)

    def run(self, sources, include_dirs, defines, top, work_dir, seed, plusargs, random_init):
        command = [os.path.join(work_dir, "obj", "simulation"), "+verilator+seed+%d" % seed]
        if random_init is not None:
            command.append("+verilator+rand+reset+2")
        return command + ["+seed=%d" % seed] + list(plusargs)


class VerilatorCoverage(Verilator):
    """Verilator with line, branch and covergroup counters, one data file a test."""

    name = "verilator-coverage"

    def build(self, sources, include_dirs, defines, top, work_dir, jobs):
        command = super().build(sources, include_dirs, defines, top, work_dir, jobs)
        return command[:1] + ["--coverage-line", "--coverage-user"] + command[1:]

    def run(self, sources, include_dirs, defines, top, work_dir, seed, plusargs, random_init):
        # tests of one build differ by seed and plusargs, so those name the data file
        key = hashlib.sha1(("%d %s" % (seed, " ".join(plusargs))).encode()).hexdigest()[:12]
        data = os.path.join(work_dir, "coverage", "%s.dat" % key)
        os.makedirs(os.path.dirname(data), exist_ok=True)
        command = super().run(sources, include_dirs, defines, top, work_dir, seed, plusargs,
                              random_init)
        return command[:1] + ["+verilator+coverage+file+" + data] + command[1:]


SIMULATORS = {simulator.name: simulator
              for simulator in (Poppy(), Verilator(), VerilatorCoverage())}
ORDER = [TEAM, "verilator"]
