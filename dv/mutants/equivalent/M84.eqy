[gold]
read_slang -DSYNTHESIS --top mtn_switch_core -G N_GMII=1 -G N_XGMII=1 -G N_CELLS=512 -G N_STREAMS=128 -G N_STREAM_SETS=64 -G N_QENTRIES=512 --keep-hierarchy -F rtl/cell_switch.f
blackbox * mtn_switch_core %d mtn_port$* %d
prep -top mtn_switch_core

[gate]
read_slang -DSYNTHESIS -I rtl/include --top mtn_switch_core -G N_GMII=1 -G N_XGMII=1 -G N_CELLS=512 -G N_STREAMS=128 -G N_STREAM_SETS=64 -G N_QENTRIES=512 --keep-hierarchy rtl/pkg/mtn_pkg.sv -F rtl/common/common.f -F rtl/time/time.f -F rtl/mac/mac.f -F rtl/fwd/fwd.f -F rtl/buf/buf.f -F rtl/egr/egr.f -F rtl/stats/stats.f -F rtl/regs/regs.f build/mutants/M84/rtl/top/mtn_switch_core.sv
blackbox * mtn_switch_core %d mtn_port$* %d
prep -top mtn_switch_core

# The core is taken with one port of each kind and the bridge's table sizes.
# Only the core and its ports are compared: every other unit, and every unit
# inside a port, is the same module on both sides and stays a box. The
# changed net itself differs, so it is no match point.
[match mtn_switch_core]
gold-nomatch g_port*.gmii_rx_er

[strategy sat]
use sat
depth 2
