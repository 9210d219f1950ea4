rtl/sbg_livebytes.sv
