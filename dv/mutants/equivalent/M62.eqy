[gold]
read_slang -DSYNTHESIS -I rtl/include --top mtn_tx_tracker -G N_LINE_PORTS=1 -G N_GMII=1 rtl/pkg/mtn_pkg.sv rtl/common/mtn_sync_fifo.sv rtl/egr/mtn_egr_arbiter.sv rtl/egr/mtn_tx_returned.sv rtl/egr/mtn_tx_overrun.sv rtl/egr/mtn_tx_tracker.sv
prep -top mtn_tx_tracker

[gate]
read_slang -DSYNTHESIS -I rtl/include --top mtn_tx_tracker -G N_LINE_PORTS=1 -G N_GMII=1 rtl/pkg/mtn_pkg.sv rtl/common/mtn_sync_fifo.sv rtl/egr/mtn_egr_arbiter.sv rtl/egr/mtn_tx_returned.sv rtl/egr/mtn_tx_overrun.sv build/mutants/M62/rtl/egr/mtn_tx_tracker.sv
prep -top mtn_tx_tracker

# One line port, as the smallest legal tracker. The extra pass of the loop
# writes lane_projection_q[NUM_TX_LANES], which does not exist and is dropped.
# Every matched net goes into one partition, because a partition for each
# bit takes longer than make formal gives a proof.
[collect mtn_tx_tracker]
group *

[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
