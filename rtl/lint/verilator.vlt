`verilator_config

// WAIVERS FOR THE DESIGN
// Every waiver carries its reason in the comment above it

// SHARED INCLUDE FILES
// Every module includes the project constants (AVP_*) inside its own body,
// so most of them are unused in any one module. The waiver goes by name
// because Verilator matched -file on only one of several included files.
lint_off -rule UNUSEDPARAM -file "*" -match "*: 'AVP_*'"

// APB PORT
// PSTRB and PPROT are ignored by the register map, every write is a full word
lint_off -rule UNUSEDSIGNAL -file "*rtl/avp_config.v" -match "*'apb_pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/avp_config.v" -match "*'apb_pprot'*"

// PDK MACRO MODELS
// Each model takes the name of its library cell, which is not the name of its file
lint_off -rule DECLFILENAME -file "*rtl/avp_macro_fakeram7_256x32.v"
lint_off -rule DECLFILENAME -file "*rtl/avp_macro_fakeregfile_128x64.v"

// RESET SYNCHRONIZER
// The synchronizer output is the asynchronous reset of the rest of the block
lint_off -rule SYNCASYNCNET -file "*rtl/avp_reset_sync.v"

// SLOT COUNT
// The slot count is checked in the scheduler unit test and has no reader in the
// top level, because the estimator counts its samples itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/avp_top.v" -match "*'bc_slot_n'*"
