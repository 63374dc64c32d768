`verilator_config

// Package constants are shared by every unit; each variant uses a subset.
lint_off -rule UNUSEDPARAM -file "*/pkg/mtn_pkg.sv"

// Every reset is sampled by the disable condition of the assertion macros as
// well as used as an asynchronous reset, which is intended.
lint_off -rule SYNCASYNCNET

// Port and lane numbers are mtn_pkg::port_t and lane_t wide in both variants.
// The drive bridge indexes its three-port arrays with their low bits only.
lint_off -rule WIDTHTRUNC -file "*/egr/mtn_read_engine.sv"
lint_off -rule WIDTHEXPAND -file "*/egr/mtn_scheduler.sv"
lint_off -rule UNUSEDSIGNAL -file "*/egr/mtn_read_engine.sv" -match "*rd_word_lane_i*"

// The close of a copy, kept for the overrun count, is a latest_start_t whose
// gate generation stays zero and is never read.
lint_off -rule UNUSEDSIGNAL -file "*/egr/mtn_tx_tracker.sv" -match "*close*"
lint_off -rule UNUSEDSIGNAL -file "*/egr/mtn_tx_overrun.sv" -match "*close*"

// The meter's product trees keep all their carry-save levels in one array,
// each level read from the one before it. Splitting the array removes the
// false loop that the whole-array view shows.
split_var -module "mtn_psfp_meter" -var "tree"
