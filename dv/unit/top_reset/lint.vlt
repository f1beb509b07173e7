`verilator_config

// The synchronised reset drives asynchronous resets and the assertions' disable iff, so it warns
// as the rtl/ waivers describe, here under the name of the synchroniser's last stage.
lint_off -rule SYNCASYNCNET -file "*rtl/fbp_reset_sync.sv" -match "*sync_q*"
