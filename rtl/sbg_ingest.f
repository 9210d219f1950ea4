rtl/sbg_ingest_stream.sv
rtl/sbg_ingest.sv
