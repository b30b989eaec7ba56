"""Python reference model of twig-seq: Mealy machines and successor trees, command and result
encodings, a behavioural sequencer model, GF(2) linear automata, and the case-file generator."""
