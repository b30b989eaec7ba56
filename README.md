# twig-seq

On-chip experiment sequencer in synthesizable SystemVerilog (sky130hd, 50 MHz). The
specification is doc/spec.rst.

Test command: `make lint test elab`
