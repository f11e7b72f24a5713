`verilator_config
// The assertion macros disable checks while rst_ni is low, which Verilator
// reports as the reset being used both asynchronously and synchronously.
lint_off -rule SYNCASYNCNET
// Every unit is read through one package; a sub-block need not use all of it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ond_pkg.sv"
// The macro models keep the platform's module names, which differ from
// their file names.
lint_off -rule DECLFILENAME -file "*fakeregfile_128x64.sv"
lint_off -rule DECLFILENAME -file "*fakeram7_2048x39.sv"
