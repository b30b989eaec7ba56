"""The case-file generator: every named case is written, deterministically, in the directive
set of tb/README.rst."""

import re

from model import gen_cases

NAMES = ["t11_sync", "t11_homing", "t11_diag", "random_trees_1", "random_trees_2",
         "random_trees_3", "run_repeat", "swap_during_run", "errors", "budget_edges",
         "timeout_edges", "faults", "latency_sweep", "lin_example", "lin_random_1",
         "lin_random_2", "lin_setlin", "reset_midrun", "customer_example", "storage_walker",
         "storage_validate", "storage_recheck", "readback", "quiet_run", "lin_selftest",
         "random_release_1", "random_release_2", "random_release_3", "random_release_4",
         "param_ranges", "param_trees_1", "param_trees_2", "param_paths", "param_lin_1",
         "param_lin_2", "param_storage",
         # release 2.0
         "periodic_upset", "periodic_overrun", "periodic_abort_edge", "periodic_stop",
         "periodic_swap", "trace_modes", "irq_sources", "copy_window", "periodic_lost_flag",
         "periodic_swap_start", "periodic_swap_pending", "periodic_abort_twice",
         "state2_after_check"]
DIRECTIVES = {"table", "t", "init", "latency", "xstall", "resstall", "mute", "illegal", "cmd",
              "expect", "wait", "drain", "latency_check", "reset", "linsys", "A", "B", "C", "D",
              "linstate", "lin_rows", "linrun", "linseq", "linfault", "end", "upset", "fail",
              "idle", "linbg", "linwait", "periodwait", "per_starts", "per_overruns", "irq",
              "walkat", "busy"}


def test_generator(tmp_path):
    gen_cases.main(["gen_cases", str(tmp_path / "one")])
    gen_cases.main(["gen_cases", str(tmp_path / "two")])
    for name in NAMES:
        first = (tmp_path / "one" / f"{name}.case").read_text()
        assert first == (tmp_path / "two" / f"{name}.case").read_text()
        lines = [l.split("#")[0].split() for l in first.splitlines()]
        lines = [l for l in lines if l]
        assert lines[-1] == ["end"]
        for tokens in lines:
            assert tokens[0] in DIRECTIVES, tokens
            if tokens[0] in ("cmd", "expect"):
                assert re.fullmatch(r"[0-9A-F]{8}", tokens[-1]), tokens
        if not name.startswith("lin_") or name == "lin_selftest":
            assert any(t[0] == "expect" for t in lines), name
        if name.startswith("storage_"):
            assert any(t[0] == "upset" for t in lines), name
    assert len(list((tmp_path / "one").glob("*.case"))) == len(NAMES)
