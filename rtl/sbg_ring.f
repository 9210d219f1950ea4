rtl/sbg_ring_ingress.sv
rtl/sbg_ring.sv
