# The switch core starts from a random register state.
DUT_tb_regs_header := mtn_switch_core
