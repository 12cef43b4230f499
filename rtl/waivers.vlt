`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// Package constants serve every unit and build, so one build leaves some unread
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
