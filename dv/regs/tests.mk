SEEDS_tb_regs := 1 2 3
DUT_tb_regs := mtn_regs
