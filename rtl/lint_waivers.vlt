`verilator_config

// The unit contracts name the abort request "abort", which is also a C library
// function; Verilator renames it in the generated model, so the name is safe.
lint_off -rule SYMRSVDWORD -file "*" -match "*abort*"

// Unit outputs that the top level does not consume. The sequencer frees H
// registers from pass_done_valid; hreg_busy, pass_done_type and pass_done_hreg
// feed the array's bound checker. The solver and conditioner report quiet and
// zero-block state that the abort and pivot paths get another way (flush
// clears the solver, a zero block reports zero sigma^2).
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'pass_done_type'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'pass_done_hreg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'hreg_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'hload_done_zero'*"

// The sample buffer is a plain beat FIFO; group boundaries and slots are
// tracked by the sequencer, so the data stream's last and slot are unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'data_beat_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'data_beat_last'*"

// AXI_ATTR holds 15 defined bits; the rest read as zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_top.v" -match "*'axi_attr'*"

// Read errors reach the scheduler through rd_err, so the beat error flags
// are not used here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_chan_cond.v" -match "*'chan_beat_err'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_data_lane.v" -match "*'sb_rd_err'*"

// Builds below 64 PEs keep only the Aq rows of their PE groups, because
// they never run iterative mode.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_mac_array.v" -match "*'aq_data'*"

// The adder trees pick a half of eight copies only in the 64-PE build,
// the only one with eight copies.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_adder_tree.v" -match "*'copy_high'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_adder_tree.v" -match "*'high'*"

// Bits dropped on purpose, such as the low bits of the beat-aligned error
// address and the fields of a decoded command that a stage does not use.
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_job_sched.v" -match "*'rd_err_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_array_ctrl.v" -match "*'cmd_layers_less'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_array_ctrl.v" -match "*'first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/vmd_array_ctrl.v" -match "*'base'*"
