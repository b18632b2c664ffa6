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

// pic_info_t.not_stored is not yet copied into COMP_W2[7] of the completion record
lint_off -rule UNUSEDSIGNAL -file "*nv_ctl_jobs.sv" -match "*Bits of signal are not used: 'info'*"
