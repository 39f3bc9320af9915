`verilator_config

// every waiver below carries its reason on the line above it

// the include files hold all shared localparams of the block or a unit and
// each module that includes one uses only some of them. Verilator attributes
// the warning to the including module's file, so it cannot be waived for the
// include files alone. An unused localparam creates no logic.
lint_off -rule UNUSEDPARAM
