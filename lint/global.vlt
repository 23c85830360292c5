`verilator_config
// SYMRSVDWORD flags names that are also C++ words: here only the struct field 'queue' (job,
// completion and error-record structures). The generated C++ renames such symbols; the RTL
// keeps the industry's usual term.
lint_off -rule SYMRSVDWORD -file "*rtl/*.sv" -match "*'queue'*"
