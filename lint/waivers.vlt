`verilator_config
// Every waiver below has the reason on the comment line right above it.

// The geometry read client of the master has no user until the collective detection unit joins the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/brq_top.v" -match "*'geo_rd_*"
