# lin_chk as cmd_rx sees it (formal/eqy/lin_chk_seen.sv), without (gold) and with (gate) a fault
# on the default of the active-row select, which only a row at or above L reaches. The select and
# the re-mapped readback stay unmatched, so the proof compares the masked readback at the
# wrapper's port; every register is matched and abc pdr proves each partition unbounded.
[gold]
read_slang rtl/twig_seq_pkg.sv rtl/ctl_lin_if.sv rtl/word_stream_if.sv rtl/lin_chk.sv formal/eqy/lin_chk_seen.sv --top lin_chk_seen
prep -top lin_chk_seen
flatten
memory_map
opt_clean

[gate]
read_slang rtl/twig_seq_pkg.sv rtl/ctl_lin_if.sv rtl/word_stream_if.sv @GATE@/lin_chk.sv formal/eqy/lin_chk_seen.sv --top lin_chk_seen
prep -top lin_chk_seen
flatten
memory_map
opt_clean

[match *]
gold-nomatch dut.active_sel
gold-nomatch dut.active_host
gold-nomatch ctl.rd_active_mask

[strategy pdr]
use sby
engine abc pdr
