# Window watchdog with every other input of the safety manager free, WDG_OPEN
# and WDG_CLOSE held while the watchdog is enabled, from 0 to 15 (small) or
# over their whole 24-bit range (full). A reference count of cycles since the
# last service, enable or fault decides each cycle: a service at a count from
# WDG_OPEN to WDG_CLOSE never faults, a service below WDG_OPEN always faults,
# and so does a count that reaches WDG_CLOSE with no service in that cycle.
# The fault status must show exactly that decision two cycles later. Both
# tasks are unbounded proofs by k-induction at depth 20.
[tasks]
small
full

[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
small: read_slang --top klt_watchdog_formal klt_pkg.sv klt_seq_if.sv klt_desc_if.sv klt_ctl_if.sv klt_safety.sv klt_safety_hookup.sv klt_watchdog_formal.sv
full: read_slang -G LIMIT=16777215 --top klt_watchdog_formal klt_pkg.sv klt_seq_if.sv klt_desc_if.sv klt_ctl_if.sv klt_safety.sv klt_safety_hookup.sv klt_watchdog_formal.sv
prep -top klt_watchdog_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_desc_if.sv
rtl/common/klt_ctl_if.sv
rtl/safety/klt_safety.sv
formal/klt_safety_hookup.sv
formal/klt_watchdog_formal.sv
