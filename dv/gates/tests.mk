SEEDS_tb_gate_engine := 1 2 3
DUT_tb_gate_engine := mtn_gates
SEEDS_tb_gate_hold_change := 1 2 3
DUT_tb_gate_hold_change := mtn_gates
SEEDS_tb_gate_hold_step := 1 2 3
DUT_tb_gate_hold_step := mtn_gates
SEEDS_tb_gate_change_refused := 1 2 3
DUT_tb_gate_change_refused := mtn_gates
