`verilator_config
// SYMRSVDWORD flags names that are also C++ words (for example the struct field 'queue').
// The generated C++ renames such symbols; the RTL keeps the industry's usual terms.
lint_off -rule SYMRSVDWORD
