rtl/sbg_term_work.sv
rtl/sbg_term_slot.sv
rtl/sbg_term.sv
