`verilator_config
// The restore port's abort field keeps the name the core interface uses; Verilator renames the
// C++ symbol it generates, so the clash with the C library's abort() is harmless
lint_off -rule SYMRSVDWORD -file "*/rtl/srr_pkg.sv" -match "*abort*"
