`verilator_config
// The observation record's huge-page field is named huge, which is also a C++
// identifier. Verilator renames it in the generated model, so the warning is
// harmless.
lint_off -rule SYMRSVDWORD -file "*" -match "*'huge'*"
