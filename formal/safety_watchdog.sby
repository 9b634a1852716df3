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
--pycode-begin--
# Paths are relative to the repository root, where the proofs are started
sources = [path.split("/")[-1] for path in open("formal/klt_safety_hookup.f").read().split()]
limit = "-G LIMIT=16777215 " if task == "full" else ""
output("read_slang " + limit + "--top klt_watchdog_formal " + " ".join(sources) + " klt_watchdog_formal.sv")
--pycode-end--
prep -top klt_watchdog_formal

[files]
--pycode-begin--
for path in open("formal/klt_safety_hookup.f").read().split():
  output(path)
--pycode-end--
formal/klt_watchdog_formal.sv
