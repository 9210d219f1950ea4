rtl/sbg_pkg.sv
-f rtl/common.f
-f rtl/sbg_mem.f
-f rtl/sbg_job.f
-f rtl/sbg_ingest.f
-f rtl/sbg_filter.f
-f rtl/sbg_markbit.f
-f rtl/sbg_stack.f
-f rtl/sbg_scanner.f
-f rtl/sbg_livebytes.f
-f rtl/sbg_reflist.f
-f rtl/sbg_ring.f
-f rtl/sbg_term.f
rtl/sbg_top.sv
