`verilator_config

// apb protection attributes carry no meaning for this slave
lint_off -rule UNUSEDSIGNAL -file "*/cmb_regs.sv" -match "*pprot_i*"

// assertions use rst_ni in disable iff, which counts as a synchronous read of an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// the package carries sizes and helpers for configurations that a given build may not use
lint_off -rule UNUSEDPARAM -file "*/cmb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cmb_pkg.sv"

// only history macros are tested in transparent mode, so the table bits of the held run mask are not read
lint_off -rule UNUSEDSIGNAL -file "*/cmb_top.sv" -match "*'hold_mask'*"

// apb protection attributes carry no meaning for the logic BIST's slave either
lint_off -rule UNUSEDSIGNAL -file "*/cmb_lbist_regs.sv" -match "*pprot_i*"

// the logic BIST's access block has a status snapshot of its own and no diagnostic segment, so the bridge's status copy and diagnostic port stay open
lint_off -rule PINCONNECTEMPTY -file "*/cmb_lbist_access.sv" -match "*status_o*"
lint_off -rule PINCONNECTEMPTY -file "*/cmb_lbist_access.sv" -match "*diag_*"

// the logic BIST package carries the sizes of every configuration and fields that only some units read
lint_off -rule UNUSEDPARAM -file "*/cmb_lbist_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cmb_lbist_pkg.sv"

// the abort field of the register outputs is a bit range of a packed struct, which never becomes a C++ name
lint_off -rule SYMRSVDWORD -file "*/cmb_lbist_pkg.sv" -match "*abort*"

// the memory BIST and the logic BIST have no link network, so the host state outputs of their taps stay open
lint_off -rule PINCONNECTEMPTY -file "*/cmb_access.sv" -match "*rti_o*"
lint_off -rule PINCONNECTEMPTY -file "*/cmb_access.sv" -match "*tlr_reg_o*"
lint_off -rule PINCONNECTEMPTY -file "*/cmb_lbist_access.sv" -match "*rti_o*"
lint_off -rule PINCONNECTEMPTY -file "*/cmb_lbist_access.sv" -match "*tlr_reg_o*"

// the hub's access block uses no diagnostic snapshot, so the bridge's diagnostic outputs stay open
lint_off -rule PINCONNECTEMPTY -file "*/cmb_hub_access.sv" -match "*diag_*"

// the hub package carries the sizes and helpers of every hub unit, and each unit reads only some
lint_off -rule UNUSEDPARAM -file "*/cmb_hub_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/cmb_hub_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*/cmb_hub_pkg.sv" -match "*abort*"

// power good clears its synchronizer at once and is also gated into the sampled copy, so that a
// fall in the instant of an edge reaches the copy at that edge
lint_off -rule SYNCASYNCNET -file "*/cmb_hub_top*.sv" -match "*port_ready_i*"
