"""Simulator command lines for dv/run_tests.py and dv/mutate.py."""

import hashlib
import os

# the team simulator runs first, and alone for mutants
TEAM = "poppy"

# a run ends at its 1000th error, so that a check that fails in every cycle (a planted bug in a
# unit under a reset check, say) leaves a log of a few hundred kilobytes rather than gigabytes;
# Verilator already ends a run at its first error
ERROR_LIMIT = 1000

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
]

# unit benches inline their tasks into one initial coroutine, so they compile at -O0
DEBUG_LEVELS = {"OPT_FAST": "-O0", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O0"}
# tb_top on 2 cores: -O1 builds in 9.4 CPU minutes, and its tests take 2.6 minutes, not 20.2
TOP_LEVELS = {"OPT_FAST": "-O1", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O1"}
TOP_BENCHES = ("tb_top", "tb_top_lanes4", "tb_top_trig_only")

# long seeds: the design and the runtime library optimized, and the once-only code and the
# initial coroutines (tools/verilator_cxx) left unoptimized
OPTIMIZED_LEVELS = {"OPT_FAST": "-O2", "OPT_SLOW": "-O0", "OPT_GLOBAL": "-O2"}


def cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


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
    build_weight = 0

    def build(self, sources, include_dirs, defines, top, work_dir, jobs):
        # elaborate alone first, so a build error is told apart from a failed run
        return [
            "poppy", "sim", "--lint-only", "--top", top,
            "--cache", os.path.join(work_dir, "cache"),
        ] + source_arguments(sources, include_dirs, defines)

    def run(self, sources, include_dirs, defines, top, work_dir, seed, plusargs, random_init):
        command = [
            "poppy", "sim", "--top", top, "--seed", str(seed),
            "--stop-after-errors", str(ERROR_LIMIT),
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
    build_weight = 1
    reusable = True
    levels = DEBUG_LEVELS
    top_levels = TOP_LEVELS
    extra_options = []

    def make_flags(self, top):
        levels = self.top_levels if top in TOP_BENCHES else self.levels
        return [" ".join("%s=%s" % item for item in sorted(levels.items()))]

    def build(self, sources, include_dirs, defines, top, work_dir, jobs):
        command = ["verilator", *VERILATOR_OPTIONS, *self.extra_options]
        for flags in self.make_flags(top):
            command += ["-MAKEFLAGS", flags]
        return command + [
            "--verilate-jobs", str(jobs), "--build-jobs", str(jobs), "--top-module", top,
            "-Mdir", os.path.join(work_dir, "obj"), "-o", "simulation",
        ] + source_arguments(sources, include_dirs, defines)

    def prune(self, work_dir):
        """Delete the generated C++ and the objects of a built model, which take up to 400 MB a
        model, and keep the simulation program, which is all that a run needs."""
        obj = os.path.join(work_dir, "obj")
        for name in os.listdir(obj):
            path = os.path.join(obj, name)
            if name != "simulation" and os.path.isfile(path):
                os.remove(path)

    def run(self, sources, include_dirs, defines, top, work_dir, seed, plusargs, random_init):
        command = [os.path.join(work_dir, "obj", "simulation"), "+verilator+seed+%d" % seed]
        if random_init is not None:
            command.append("+verilator+rand+reset+2")
        return command + ["+seed=%d" % seed] + list(plusargs)


class VerilatorOptimized(Verilator):
    """Verilator with the design optimized, for long runs such as make regress."""

    name = "verilator-opt"
    levels = OPTIMIZED_LEVELS
    top_levels = OPTIMIZED_LEVELS

    def make_flags(self, top):
        wrapper = os.path.join(os.path.dirname(os.path.abspath(__file__)), "verilator_cxx")
        return super().make_flags(top) + ["OBJCACHE=%s" % wrapper]


class VerilatorCoverage(Verilator):
    """Verilator with line, branch and covergroup counters, one data file a test."""

    name = "verilator-coverage"
    top_levels = DEBUG_LEVELS
    extra_options = ["--coverage-line", "--coverage-user"]

    def run(self, sources, include_dirs, defines, top, work_dir, seed, plusargs, random_init):
        # tests of one build differ by seed and plusargs, so those name the data file
        key = hashlib.sha1(("%d %s" % (seed, " ".join(plusargs))).encode()).hexdigest()[:12]
        data = os.path.join(work_dir, "coverage", "%s.dat" % key)
        os.makedirs(os.path.dirname(data), exist_ok=True)
        command = super().run(sources, include_dirs, defines, top, work_dir, seed, plusargs,
                              random_init)
        return command[:1] + ["+verilator+coverage+file+" + data] + command[1:]


SIMULATORS = {simulator.name: simulator
              for simulator in (Poppy(), Verilator(), VerilatorOptimized(), VerilatorCoverage())}
ORDER = [TEAM, "verilator"]
# long runs such as the regression: the team simulator and the optimized Verilator build
LONG_RUNS = [TEAM, "verilator-opt"]
