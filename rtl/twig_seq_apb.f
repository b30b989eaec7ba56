-f rtl/twig_seq.f
rtl/apb/twig_seq_apb_pkg.sv
rtl/apb/fifo_if.sv
rtl/apb/sync_fifo.sv
rtl/apb/apb_regs.sv
rtl/apb/twig_seq_apb.sv
