`verilator_config

lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'IOCB_*'"  // every unit includes all shared definitions and uses a few of them
