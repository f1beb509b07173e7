# sourced by every step before the design is loaded, in the place of the platform's own script
set platform_script $::env(PLATFORM_DIR)/liberty_suppressions.tcl
if { [file exists $platform_script] } {
  source $platform_script
}

# the synchronised reset drives every asynchronous clear, so each step that times or repairs
# the layout must check recovery and removal at those pins
set ::sta_recovery_removal_checks_enabled 1
