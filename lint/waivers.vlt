`verilator_config

// apb protection attributes carry no meaning for this slave
lint_off -rule UNUSEDSIGNAL -file "*/cmb_regs.sv" -match "*pprot_i*"

// assertions use rst_ni in disable iff, which counts as a synchronous read of an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// the package carries sizes and helpers for configurations that a given build may not use
lint_off -rule UNUSEDPARAM -file "*/cmb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cmb_pkg.sv"

// the readback of spare defects belongs to the repair flow, which is not built yet
lint_off -rule UNUSEDSIGNAL -file "*/cmb_top.sv" -match "*'defect'*"

// only history macros are tested in transparent mode, so the table bits of the held run mask are not read
lint_off -rule UNUSEDSIGNAL -file "*/cmb_top.sv" -match "*'hold_mask'*"
