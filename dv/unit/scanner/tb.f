rtl/sbg_pkg.sv
-f rtl/common.f
-f rtl/models.f
-f rtl/sbg_scanner.f
dv/unit/scanner/tb_scanner.sv
