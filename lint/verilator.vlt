`verilator_config
// Packages hold encodings and constants for every unit; a single build does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// Package functions take the whole configuration struct or address and read only some fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
// The assertion macros disable properties on the asynchronous reset ('disable iff'); Verilator
// reports that reset as also used synchronously. Only simulation checkers use it that way.
lint_off -rule SYNCASYNCNET
