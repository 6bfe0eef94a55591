`verilator_config

// The package is shared by both builds and the testbenches, so a build need
// not use every constant it declares.
lint_off -rule UNUSEDPARAM -file "*rtl/swr_pkg.sv"

// Identifiers that are C++ words (abort is a stream marker bit) are renamed
// in the generated C++, which is all this warning concerns.
lint_off -rule SYMRSVDWORD
