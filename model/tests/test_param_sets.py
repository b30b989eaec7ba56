"""The generator at the other parameter sets (Makefile TS_PARAMS_*): every param_* case is built
from the set's ranges, so its only RANGE errors are the edges param_ranges probes on purpose."""

import pytest

from model import gen_cases

SETS = {
    "narrow": "--X_W 1 --Y_W 1 --NODES 2 --W_W 1 --M 1 --L 1 --K_MAX 8 --TIMEOUT_CYC 2 "
              "--LABEL_W 1 --RUN_W 1",
    "wide": "--X_W 4 --Y_W 4 --NODES 32 --W_W 8 --M 8 --L 8 --K_MAX 1 --TIMEOUT_CYC 65535 "
            "--LABEL_W 8 --RUN_W 8",
}
RANGE_ERROR = "error RANGE"


@pytest.mark.parametrize("name", sorted(SETS))
def test_param_cases_fit_the_set(tmp_path, monkeypatch, name):
    # main() sets the generator's parameters; the other tests use the defaults.
    monkeypatch.setattr(gen_cases, "PARAMS", gen_cases.PARAMS)
    monkeypatch.setattr(gen_cases, "MAX_WEIGHT", gen_cases.MAX_WEIGHT)
    gen_cases.main(["gen_cases", str(tmp_path), *SETS[name].split()])
    written = {path.stem for path in tmp_path.glob("*.case")}
    assert {f"param_{n}" for n in ("ranges", "paths", "storage", "trees_1", "trees_2", "lin_1",
                                   "lin_2")} <= written
    for path in tmp_path.glob("param_*.case"):
        lines = path.read_text().splitlines()
        sent = [line for line in lines if line.startswith("cmd ")]
        errors = [line for line in lines if line.startswith("expect c") and RANGE_ERROR in line]
        probes = [line for line in sent if line.rstrip().endswith(": RANGE")]
        if path.stem == "param_ranges":
            assert len(errors) == len(probes) > 0
        else:
            assert not errors, (path.stem, errors[:3])
