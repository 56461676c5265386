`verilator_config
// Launch requests of both kinds are sent alike, so egress ignores the release bit
lint_off -rule UNUSEDSIGNAL -file "*/timing/als_egress.v" -match "*: 'launch_request_data'?76?"
// The PCF window is compared in whole ns modulo 2^40, like every launch time
lint_off -rule UNUSEDSIGNAL -file "*/timing/als_egress.v" -match "*: 'pcf_win_start'?63:56,15:0?"
lint_off -rule UNUSEDSIGNAL -file "*/timing/als_egress.v" -match "*: 'pcf_win_end'?63:56,15:0?"
// Table data bits above the schedule entry are defined as zero and ignored on write
lint_off -rule UNUSEDSIGNAL -file "*/timing/als_sched_table.v" -match "*: 'table_req_wdata'?127:56?"
// Warnings inside an include file are matched against the including file, so the
// shared include files' unused constants are waived here for the timing files
lint_off -rule UNUSEDPARAM -file "*/timing/als_*.v" -match "Parameter is not used: '*'"
