# Forsythia-TF

## Running the checks

You need Verilator, slang, Verible and the team's simulation, synthesis, layout
and equivalence tools on PATH, and Python 3.11 with the packages that
`.ci/run` installs. Run every command from the repository root. Results and
logs go to `build/`, which git ignores.

| Command | What it checks |
| --- | --- |
| `make lint elab test` | The full set of checks that CI runs |
| `make lint` | Verilator `-Wall` and slang on the large and the small build |
| `make elab` | The elaboration check on both builds, refusing latches, loops and undriven or multiply driven nets |
| `make test` | Every cocotb test module on the simulator, on the large build and on the small build where a module asks for it |
| `make test TESTS=name` | One test module, named with or without its `test_` prefix |
| `make test BUILD=small` | Only the modules that run on the small build |
| `make test SIM=verilator` | The same modules under Verilator |
| `make test SEED=n` | Another seed for the random initial state and for cocotb |
| `make format-check` | The Verible format of the RTL |
| `make mutants` | The mutation table in `doc/mutants.rst` |
| `.ci/run` | What CI runs, after installing the Python packages |

`make test` prints one line a module as it runs and ends with the line
`N passed, N failed`. A module fails when a test fails, when the simulator
reports an error or a failed assertion, and when it writes no results.

A top-level test module is `dv/tests/test_*.py` and runs on `fsy_top`. A unit
test module is `dv/unit/<unit>/test_*.py`. The first word of the file
`dv/unit/<unit>/toplevel` names its toplevel, and SystemVerilog files in that
folder join the sources. A module runs on the large build unless it sets
`BUILDS = ["large", "small"]` at module level, and `TOPLEVEL = "name"` there
overrides the toplevel. Tests find `dv/tb/` and `dv/model/` on their Python path
and the build name in the environment variable `FSY_BUILD`.
