"""lin_solve's encoder against the words of doc/lin_solve.rst, the command-level model's checks
and their order, and the case and vector generator: deterministic, in the bench's directive set."""

import re

import numpy as np

from model import gen_ls_cases, ls_encode as enc, ls_model

SPEC_EXAMPLE = [0x20040402, 0x30000001, 0x30010002, 0x30020004, 0x30030008, 0x40000001,
                0x40010000, 0x40020003, 0x40030002, 0x50000002, 0x50010008, 0x50020000,
                0x50030002, 0x60000001, 0x60010000, 0x60020000, 0x60030000]


def test_command_words_of_the_specification():
    assert enc.set_dim(4, 4, 2) == 0x20040402
    assert enc.wr_row("A", 3, 8) == 0x30030008
    assert enc.capture(16) == 0x70000010
    assert enc.solve() == 0x80000000
    assert enc.read(enc.T_SAMPLE, 5) == 0x94050000
    assert enc.read(enc.T_DIM) == 0x95000000
    assert enc.status() == 0xA0000000
    assert enc.abort() == 0xB0000000


def test_lecture_example_of_the_specification():
    """s(0) = (0,1,0,1), u = (1,0), (0,0): samples (1, 0xA), (0, 0xB) and the words listed."""
    tap = gen_ls_cases.lecture_tap(0b1010)
    assert tap.run([1, 0]) == [0xA, 0xB]
    assert tap.state == 0b1111
    dev = enc.Device()
    for word in SPEC_EXAMPLE:
        assert dev.command(word) == ([], False)
    assert dev.command(enc.capture(2)) == ([], True)
    assert dev.capture_done(enc.CAPTURED, [(1, 0xA), (0, 0xB)], 2) == 0x6A020002
    assert dev.command(enc.solve()) == ([], True)
    assert dev.solve_done() == [0x12208000, 0x2000000A, 0x3000000A, 0x4000000A, 0x5000000A]


def test_check_order():
    """UNKNOWN_OP, RANGE, BUSY, NO_DIM, NO_WINDOW: the first that fails names the reason."""
    dev = enc.Device()
    assert dev.command(0xF0000000) == ([enc.error_word(enc.UNKNOWN_OP, 0xF)], False)
    assert dev.command(enc.capture(0), busy=True)[0] == [enc.error_word(enc.RANGE, enc.CAPTURE)]
    assert dev.command(enc.solve(), busy=True)[0] == [enc.error_word(enc.BUSY, enc.SOLVE)]
    assert dev.command(enc.solve())[0] == [enc.error_word(enc.NO_DIM, enc.SOLVE)]
    dev.command(enc.set_dim(1, 1, 0))
    assert dev.command(enc.solve())[0] == [enc.error_word(enc.NO_WINDOW, enc.SOLVE)]
    assert dev.command(enc.read(enc.T_SAMPLE, 0))[0] == [enc.error_word(enc.RANGE, enc.READ)]
    assert dev.command(enc.status())[0] == [enc.status_word(enc.OP_IDLE, 0, 6)]
    assert dev.command(enc.abort()) == ([], False)


def test_range_per_parameter_set():
    small, big = enc.Device(enc.Params()), enc.Device(enc.BIG)
    assert small.range_error(enc.wr_row("A", 0, 0x100))
    assert not big.range_error(enc.wr_row("A", 0, 0x100))
    assert small.range_error(enc.wr_row("B", 0, 4)) and not big.range_error(enc.wr_row("B", 0, 4))
    assert not small.range_error(enc.wr_row("B", 0, 0x300))  # bits [15:8] are reserved
    assert small.range_error(enc.set_dim(9, 1, 1)) and not big.range_error(enc.set_dim(9, 1, 1))
    assert big.range_error(enc.capture(33)) and not big.range_error(enc.capture(32))


def test_error_count_saturates():
    dev = enc.Device()
    for _ in range(300):
        dev.command(0xC0000000)
    dev.command(enc.clear())
    assert dev.command(enc.status())[0] == [enc.status_word(enc.OP_IDLE, 0, 255)]


def test_solve_ignores_bits_beyond_the_dimensions():
    """Rows and columns beyond n, m, l change nothing."""
    rng = np.random.default_rng(5)
    params = enc.Params()
    tap, written = gen_ls_cases.random_system(rng, params, 3, 2, 1)
    clean = gen_ls_cases.random_system(np.random.default_rng(5), params, 3, 2, 1, junk=False)[1]
    window = [(int(rng.integers(0, 4)), int(rng.integers(0, 16))) for _ in range(6)]
    groups = []
    for rows in (written, clean):
        dev = enc.Device(params)
        dev.command(enc.set_dim(3, 2, 1))
        for name, matrix in zip("ABCD", rows):
            for index, row in enumerate(matrix):
                dev.command(enc.wr_row(name, index, row))
        dev.command(enc.capture(6))
        dev.capture_done(enc.CAPTURED, window, 6)
        dev.command(enc.solve())
        groups.append(dev.solve_done())
    assert groups[0] == groups[1]


def test_elim_vectors_agree_with_stream_events():
    """The generator's per-row outcomes (cached row space) against ls_model.stream_events."""
    params = enc.Params()
    text = gen_ls_cases.elim_vectors(params, "check", 77, 12)
    rows = []
    for line in text.splitlines():
        tokens = line.split()
        if tokens and tokens[0] == "solve":
            rows = []
        if tokens and tokens[0] == "row" and tokens[1] == "0":
            rows.append((int(tokens[2], 16), int(tokens[3]), int(tokens[8])))
        if tokens and tokens[0] == "done" and tokens[1] == "0" and tokens[2] == "0":
            width = params.N
            events = ls_model.stream_events(
                [(ls_model.int_to_bits(coef, width), rhs) for coef, rhs, _ in rows], width)
            assert [rank for _, rank in events] == [rank for _, _, rank in rows]
            assert int(tokens[3]) == (events[-1][1] if events else 0)


DIRECTIVES = {"params", "block", "A", "B", "C", "D", "state", "resstall", "cmd", "at", "expect",
              "valid_at", "valid_at_stream", "target", "capture_measure", "tap", "go", "tapwait",
              "drain", "idle", "reset", "end", "res_low_until"}


def test_generator(tmp_path):
    gen_ls_cases.main(["gen_ls_cases", str(tmp_path / "one")])
    gen_ls_cases.main(["gen_ls_cases", str(tmp_path / "two")])
    names = sorted(path.name for path in (tmp_path / "one").rglob("*") if path.is_file())
    assert len(names) > 20
    for path in sorted((tmp_path / "one").rglob("*")):
        if not path.is_file():
            continue
        text = path.read_text()
        assert text == (tmp_path / "two" / path.relative_to(tmp_path / "one")).read_text()
        if path.suffix != ".case":
            continue
        lines = [l.split("#")[0].split() for l in text.splitlines()]
        lines = [l for l in lines if l]
        assert lines[0] == ["params", "8", "4", "2", "16", "1024"]
        assert lines[-1] == ["end"]
        for tokens in lines:
            assert tokens[0] in DIRECTIVES, tokens
            if tokens[0] == "expect":
                assert re.fullmatch(r"[0-9A-F]{8}", tokens[1]), tokens
            if tokens[0] in ("cmd", "at"):
                assert tokens[-1] in ("n", "r", "o"), tokens
        assert any(t[0] == "expect" for t in lines), path.name
