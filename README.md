# twig-seq

twig-seq is an on-chip experiment sequencer in synthesizable SystemVerilog, for bring-up and
in-field checks of control FSMs and GF(2) linear blocks that have no scan access. It drives the
machine under test through a stored, weighted, adaptive experiment tree over valid/ready streams
and reports which state the machine started or ended in, or that it matches no good state. Its
lin_chk unit checks a GF(2) linear block by reconstructing each applied input from the block's
outputs. One clock (50 MHz on sky130hd), one synchronous reset, flat ports.

The specification is [doc/spec.rst](doc/spec.rst): block diagram, parameters, ports, command and
result encodings, timing diagrams, error policy and invariants.

## Repository

| path | contents |
|---|---|
| `rtl/` | the design: package, unit interfaces, six units, top level `twig_seq`; file list `rtl/twig_seq.f` |
| `tb/chk/` | one bound checker module per unit (assertions), file list `tb/chk/chk.f` |
| `tb/unit/` | unit test benches, one folder per unit |
| `tb/top/` | top-level test bench (host, Mealy target, linear-block model, monitor, scoreboard) |
| `tests/cases/` | hand-written top-level cases |
| `model/` | Python reference model: Mealy machines, weighted successor trees, GF(2) reconstruction rows, case generator, pytest |
| `syn/` | timing constraints and OpenROAD-flow-scripts settings for sky130hd |
| `doc/` | specification |

## Build and test

Test command (what CI runs through `.ci/run`):

    make lint test elab

- `make lint`: Verilator `--lint-only -Wall` and slang on the whole design, and Verible's format
  check of every SystemVerilog file.
- `make test`: the Python model's pytest suite, then every unit bench and the top-level bench,
  each test on a fixed seed, built with `--assert --x-initial unique --x-assign unique` and run
  with `+verilator+rand+reset+2`. It ends with one line `N passed, N failed, N known failing`
  and fails if any test outside `tests/known_failing.txt` fails or a bench produced no results.
- `make elab`: Yosys reads the whole design through slang; it fails on a latch, a combinational
  loop, or an undriven or multiply driven net.

Single benches: `make test_walker`, `make test_top`, ... ; `make BUILD=<dir> ...` builds elsewhere.
The Python packages (numpy, galois, pytest; `model/requirements.txt`) are installed into
`build/venv` by the Makefile. Tools used: Verilator 5.052, slang, Verible, Yosys with read_slang,
Python 3.11.

## Known issues

See the list at the end of this file; it is kept with the code.
