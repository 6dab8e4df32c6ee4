`verilator_config
// Write-path inputs are unused until the write encoders are built
lint_off -rule UNUSEDSIGNAL -file "*rtl/wp_top.v" -match "*s_axis_t*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wp_top.v" -match "*wphy_pull*"
