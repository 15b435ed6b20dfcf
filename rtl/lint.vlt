`verilator_config
// The package serves every unit, so each unit build leaves some of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ibs_pkg.sv"
// The read package serves the whole scheduler, so a build of one read submodule leaves some of it unused.
lint_off -rule UNUSEDPARAM -file "*rtl/read/ibs_read_pkg.sv"
// Interfaces carry fields that only some builds read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/if/*"
// The register field is named ABORT; Verilator mangles the C++ keyword by itself.
lint_off -rule SYMRSVDWORD -file "*rtl/common/if/ibs_csr_if.sv"
// The DFG pass folds the line FIFO's encoder input into the stored word it feeds, which shows as
// a loop through the encoder although no bit depends on itself.
lint_off -rule UNOPTFLAT -file "*rtl/common/ibs_secded_enc.sv" -match "*u_data.g_group*"
