`verilator_config

// the localparam include files are included whole into every module that
// uses them, and most of their names are unused in any one module. Verilator
// checks UNUSEDPARAM per module and cannot tell a constant that no module uses
// from one that another module uses, so the waiver covers the whole files.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "Parameter is not used: *"
