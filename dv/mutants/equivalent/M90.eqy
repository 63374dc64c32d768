[gold]
read_slang -DSYNTHESIS -I rtl/include --top mtn_frer_counters rtl/pkg/mtn_pkg.sv rtl/buf/mtn_store_pkg.sv rtl/common/mtn_ram_1r1w.sv rtl/buf/mtn_frer_counters.sv
prep -top mtn_frer_counters
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[gate]
read_slang -DSYNTHESIS -I rtl/include --top mtn_frer_counters rtl/pkg/mtn_pkg.sv rtl/buf/mtn_store_pkg.sv rtl/common/mtn_ram_1r1w.sv build/mutants/M90/rtl/buf/mtn_frer_counters.sv
prep -top mtn_frer_counters
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

# The reset value of q_write_q only ever travels with RCVY_OP_NONE in
# q_op_q, so the two are proved together.
[match mtn_frer_counters]
gold-nomatch q_op_q
gold-nomatch q_write_q

[strategy sat]
use sat
depth 6
timeout 20

[strategy pdr]
use sby
engine abc pdr
