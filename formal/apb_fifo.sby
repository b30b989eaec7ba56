[tasks]
depth2
depth3
depth8

[options]
mode prove

[engines]
abc pdr

[script]
depth2: read_slang fifo_if.sv sync_fifo.sv apb_fifo_fv.sv --top apb_fifo_fv -G DEPTH=2 -G WIDTH=3
depth3: read_slang fifo_if.sv sync_fifo.sv apb_fifo_fv.sv --top apb_fifo_fv -G DEPTH=3 -G WIDTH=3
depth8: read_slang fifo_if.sv sync_fifo.sv apb_fifo_fv.sv --top apb_fifo_fv -G DEPTH=8 -G WIDTH=4
prep -top apb_fifo_fv

[files]
rtl/apb/fifo_if.sv
rtl/apb/sync_fifo.sv
formal/apb_fifo_fv.sv
