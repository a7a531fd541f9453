`verilator_config

// the synchronizer's stages are cleared asynchronously by rst_n and released on clk, which is its purpose
lint_off -rule SYNCASYNCNET -file "*/common/slv_sync_reset.v"
