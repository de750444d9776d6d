`verilator_config

// the localparam include files are included whole into every module that
// uses them, and Verilator reports their unused names module by module, so
// the include folder is waived as a whole
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "Parameter is not used: *"
