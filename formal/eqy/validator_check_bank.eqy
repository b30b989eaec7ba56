# The validator as the rest of twig_seq sees it (formal/eqy/validator_seen.sv), without (gold) and
# with (gate) a fault on the reset value of check_bank. Its state register, check_bank and the
# strobe nets derived from the state stay unmatched, so the proof covers them sequentially from
# reset instead of cutting the design there; abc pdr makes the proof unbounded.
[gold]
read_slang rtl/twig_seq_pkg.sv rtl/ctl_val_if.sv rtl/val_bank_if.sv rtl/validator.sv formal/eqy/validator_seen.sv --top validator_seen
prep -top validator_seen
flatten
memory_map
opt_clean

[gate]
read_slang rtl/twig_seq_pkg.sv rtl/ctl_val_if.sv rtl/val_bank_if.sv @GATE@/validator.sv formal/eqy/validator_seen.sv --top validator_seen
prep -top validator_seen
flatten
memory_map
opt_clean

[match *]
gold-nomatch started
gold-nomatch dut.state
gold-nomatch done
gold-nomatch set_valid
gold-nomatch ctl.done
gold-nomatch bank.set_valid
gold-nomatch dut.check_bank
gold-nomatch ctl.bank
gold-nomatch bank.set_bank

[strategy pdr]
use sby
engine abc pdr
