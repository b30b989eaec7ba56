tb/chk/stream_chk.sv
tb/chk/cmd_rx_chk.sv
tb/chk/tree_bank_chk.sv
tb/chk/validator_chk.sv
tb/chk/walker_chk.sv
tb/chk/lin_chk_chk.sv
tb/chk/res_tx_chk.sv
tb/chk/twig_seq_cover.sv
tb/chk/period_tmr_chk.sv
tb/chk/trace_buf_chk.sv
tb/chk/irq_ctl_chk.sv
