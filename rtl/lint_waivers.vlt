`verilator_config

// The unit contracts name the abort request "abort", which is also a C library
// function; Verilator renames it in the generated model, so the name is safe.
lint_off -rule SYMRSVDWORD -match "*abort*"
