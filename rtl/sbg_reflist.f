rtl/sbg_reflist.sv
