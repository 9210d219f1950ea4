rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rst_sync.sv
rtl/sbg_ring_ingress.sv
rtl/sbg_ring.sv
rtl/sbg_term_work.sv
rtl/sbg_term_slot.sv
rtl/sbg_term.sv
dv/unit/ring/tb_ring_stub.sv
dv/unit/ring/tb_ring.sv
