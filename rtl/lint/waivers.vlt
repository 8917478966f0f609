`verilator_config
// The restore port's abort field keeps the name the core interface uses; Verilator renames the
// C++ symbol it generates, so the clash with the C library's abort() is harmless
lint_off -rule SYMRSVDWORD -file "*srr_pkg.sv" -match "*abort*"

// The AXI response and burst codes are named in full for the testbench as well
lint_off -rule UNUSEDPARAM -file "*srr_pkg.sv" -match "*AxiRespDecerr*"
lint_off -rule UNUSEDPARAM -file "*srr_pkg.sv" -match "*AxiBurstFixed*"

// Checkers sample the asynchronous reset in disable iff, which Verilator reports as a mixed use
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The tag code is checked by encoding the stored fields again, so the RTL reads only its rows;
// the generated column table stays as the definition of the code that the testbench uses
lint_off -rule UNUSEDPARAM -file "*srr_hsiao_pkg.sv" -match "*HsiaoTagColumns*"
