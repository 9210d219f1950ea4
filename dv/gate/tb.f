dv/gate/tb_gate_reset.sv
