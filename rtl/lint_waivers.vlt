`verilator_config

// package constants serve every unit, and no single module reads them all
lint_off -rule UNUSEDPARAM -file "*/ocn_pkg.sv"

// a unit package names every state and constant of its unit, and a module
// linted on its own reads only some of them
lint_off -rule UNUSEDPARAM -file "*/ocn_*_pkg.sv"

// package helpers take a whole struct and read only the fields they need
lint_off -rule UNUSEDSIGNAL -file "*/ocn_pkg.sv" -match "*function variable*"

// library outputs a unit has no use for, such as a FIFO count, are left open by name
lint_off -rule PINCONNECTEMPTY

// with VIRT_EN = 0 one function exists, and the configuration levels of the
// other functions at the top-level ports are left unread
lint_off -rule UNUSEDSIGNAL -file "*/ocn_top.sv" -match "*'i_msix_en'*"
lint_off -rule UNUSEDSIGNAL -file "*/ocn_top.sv" -match "*'i_func_mask'*"
