# Recovery bound: with a register block that answers a repair within 8 cycles, the
# sequencer leaves recovery at most 9 cycles after entering it, from any reachable
# state and for any fault, frame and host input. k-induction at depth 20.
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
--pycode-begin--
# Paths are relative to the repository root, where the proofs are started
sources = [path.split("/")[-1] for path in open("formal/klt_safety_hookup.f").read().split()]
output("read_slang --top klt_safety_formal " + " ".join(sources) + " klt_safety_formal.sv")
--pycode-end--
prep -top klt_safety_formal

[files]
--pycode-begin--
for path in open("formal/klt_safety_hookup.f").read().split():
  output(path)
--pycode-end--
formal/klt_safety_formal.sv
