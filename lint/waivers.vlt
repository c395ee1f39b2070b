// =============================================================================
// waivers.vlt : Verilator lint waivers with their reasons
// =============================================================================

`verilator_config

// Shared package
// The package holds the constants of every unit, and no build reads them all.
lint_off -rule UNUSEDPARAM -file "*/sbk_pkg.sv"

// Snapshot beats
// The wipe pairs beats with its requests by order, and read errors reach the
// scheduler on their own interface, so the beat tag and error flag are read by
// checkers and monitors only.
lint_off -rule UNUSEDSIGNAL -file "*sbk_snap_if.sv" -match "*Signal is not used: 'beat_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_snap_if.sv" -match "*Signal is not used: 'beat_error'*"

// Each build's ingest reads only its own snapshot source: the receiver the
// slot selection in bits 41:40, the offload build the base address in bits 39:0.
lint_off -rule UNUSEDSIGNAL -file "*sbk_snap_if.sv" -match "*Bits of signal are not used: 'req'?41:40?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_snap_if.sv" -match "*Bits of signal are not used: 'req'?39:0?*"

// AXI read data
// Every read uses one ID, the landing buffer counts beats, and RRESP[1] alone
// tells SLVERR and DECERR from OKAY, so RID, RLAST and RRESP[0] are unused.
lint_off -rule UNUSEDSIGNAL -file "*sbk_axi_rd_if.sv" -match "*Signal is not used: 'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_axi_rd_if.sv" -match "*Signal is not used: 'rlast'*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_axi_rd_if.sv" -match "*Bits of signal are not used: 'rresp'?0?*"

// Slot numbers
// Only the scheduler and the peak unit read a tag's slot number, in bits 3:0.
// The units that hold frames match kills by job and bin, and the scheduler's
// last command is matched the same way.
lint_off -rule UNUSEDSIGNAL -file "*sbk_wipe_pkg.sv" -match "*Bits of function variable are not used: '*tag'?3:0?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_xmul_pkg.sv" -match "*Bits of function variable are not used: '*tag'?3:0?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_comb_control.sv" -match "*Bits of * are not used: '*tag'?3:0?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_comb_full.sv" -match "*Bits of signal are not used: 'kill_tag'?3:0?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_sched.sv" -match "*Bits of signal are not used: 'last_tag'?3:0?*"

// Combiner groups
// The aligned trials of a group take the pilot sum of its lane 0, and the
// other lanes use theirs in pilot mode alone, inside the lane.
lint_off -rule UNUSEDSIGNAL -file "*sbk_comb_group.sv" -match "*Bits of signal are not used: 'part_pilot'?191:48?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_comb_group.sv" -match "*Bits of signal are not used: 'part_valid'?3:1?*"
lint_off -rule UNUSEDSIGNAL -file "*sbk_comb_group.sv" -match "*Bits of signal are not used: 'part_flip'?3:1?*"
