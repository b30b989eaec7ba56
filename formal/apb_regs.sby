[tasks]
free
bus
defaults

[options]
mode prove

[engines]
abc pdr

[script]
free: read_slang twig_seq_apb_pkg.sv fifo_if.sv sync_fifo.sv apb_regs.sv apb_regs_props.sv apb_regs_fv.sv --top apb_regs_fv
bus: read_slang -D APB_BUS_KEPT twig_seq_apb_pkg.sv fifo_if.sv sync_fifo.sv apb_regs.sv apb_regs_props.sv apb_regs_fv.sv --top apb_regs_fv
defaults: read_slang -D APB_BUS_KEPT twig_seq_apb_pkg.sv fifo_if.sv sync_fifo.sv apb_regs.sv apb_regs_props.sv apb_regs_fv.sv --top apb_regs_fv -G CMD_DEPTH=8 -G RES_DEPTH=16
prep -top apb_regs_fv

[files]
rtl/apb/twig_seq_apb_pkg.sv
rtl/apb/fifo_if.sv
rtl/apb/sync_fifo.sv
rtl/apb/apb_regs.sv
formal/apb_regs_props.sv
formal/apb_regs_fv.sv
