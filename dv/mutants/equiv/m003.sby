# m003 against the original by k-induction. Run from the mutant's copy with
# ORIGINAL_TREE set to the unmutated tree.
[options]
mode prove
depth 8
multiclock off

[engines]
smtbmc yices

[script]
read_slang -I . mo_pkg.sv mo_burst_monitor_pkg.sv original.sv --top mo_burst_monitor_window
rename mo_burst_monitor_window mo_burst_monitor_window_original
read_slang -I . mo_pkg.sv mo_burst_monitor_pkg.sv mutant.sv --top mo_burst_monitor_window
rename mo_burst_monitor_window mo_burst_monitor_window_mutant
# Every register becomes a port, so the miter can state the induction helpers
expose -dff mo_burst_monitor_window_original mo_burst_monitor_window_mutant
read_slang -I . mo_pkg.sv mo_burst_monitor_pkg.sv m003_miter.sv --top mo_m003_miter
prep -top mo_m003_miter

[files]
mo_assert.svh ../../../rtl/pkg/mo_assert.svh
mo_pkg.sv ../../../rtl/pkg/mo_pkg.sv
mo_burst_monitor_pkg.sv ../../../rtl/mo_burst_monitor_pkg.sv
original.sv $ORIGINAL_TREE/rtl/mo_burst_monitor_window.sv
mutant.sv ../../../rtl/mo_burst_monitor_window.sv
m003_miter.sv
