`verilator_config

// the assertion macros disable on the asynchronous reset, which is not a synchronous use of it
lint_off -rule SYNCASYNCNET

// the package holds constants shared by every unit and build, not all of which each unit reads
lint_off -rule UNUSEDPARAM -file "*lub_pkg.sv"

// field names such as queue and abort are not C++ identifiers in the checked source
lint_off -rule SYMRSVDWORD
