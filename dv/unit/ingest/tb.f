rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_flop_ram.sv
rtl/sbg_ingest_stream.sv
rtl/sbg_ingest.sv
dv/unit/ingest/tb_ingest.sv
