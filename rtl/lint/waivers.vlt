`verilator_config

// the localparam include files are included whole into every module that
// uses them, so most of their names are unused in any one module
lint_off -rule UNUSEDPARAM -file "*.vh" -match "Parameter is not used: *"
