`verilator_config

// the shared packages define what every unit may use; a unit uses only some of it
lint_off -rule UNUSEDPARAM -file "*pkg.sv"

// every unit takes the four build parameters, whether or not its logic depends on them
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'NUM_STREAMS'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'MAX_PIC_WIDTH'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'MAX_PIC_HEIGHT'*"
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'MAX_BIT_DEPTH'*"

// fill counts of FIFOs whose consumer does not need them are left open
lint_off -rule PINCONNECTEMPTY
