`verilator_config
// The restore port's abort field keeps the name the core interface uses; Verilator renames the
// C++ symbol it generates, so the clash with the C library's abort() is harmless
lint_off -rule SYMRSVDWORD -file "*srr_pkg.sv" -match "*abort*"

// The AXI response and burst codes are named in full for the testbench as well
lint_off -rule UNUSEDPARAM -file "*srr_pkg.sv" -match "*AxiRespDecerr*"
lint_off -rule UNUSEDPARAM -file "*srr_pkg.sv" -match "*AxiBurstFixed*"

// The bound checkers sample the synchronized reset in disable iff, which Verilator reports as a
// mixed use of the synchronizer's output flop. The waiver matches only a message that places the
// synchronous use in a checker under rtl/sva, and the runs without the checkers still report a
// use of the reset as data in the shipped RTL.
lint_off -rule SYNCASYNCNET -file "*srr_reset_sync.sv" -match "*rtl/sva/*"

// The tag code is checked by encoding the stored fields again, so the RTL reads only its rows;
// the generated column table stays as the definition of the code that the testbench uses
lint_off -rule UNUSEDPARAM -file "*srr_hsiao_pkg.sv" -match "*HsiaoTagColumns*"
