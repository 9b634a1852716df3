# Exposure line counter copies of the safety manager against the merge unit.
# The merge unit is the real RTL with its RAMs cut. Its input stream, flush,
# output stalls and exposure count are free, except that no SOF beat ends a
# line, which holds at 64-pixel lines. Every input of the safety manager is
# free. Task clean excludes injections into the copies (targets 4 to 9) and
# proves that the merge unit's counters only step by one, clear or hold, and
# that both copies of each counter always equal its value of the cycle
# before, so the copies never disagree. Task upset leaves every injection
# free and proves that a flip of any copy outside recovery raises COUNTER in
# the next cycle, unless a recovery starts there, and that a recovery starts
# within two cycles. Both tasks are unbounded proofs by k-induction at depth
# 4.
[tasks]
clean
upset

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
--pycode-begin--
# Paths are relative to the repository root, where the proofs are started
hookup = [path.split("/")[-1] for path in open("formal/klt_safety_hookup.f").read().split()]
merge = ["klt_pix_if.sv", "klt_exp_if.sv", "klt_fault_if.sv", "klt_frame_if.sv", "klt_secded_pkg.sv",
         "klt_secded_enc.sv", "klt_secded_dec.sv", "klt_ram_sp.sv", "fakeram7_2048x39.sv", "klt_skid.sv",
         "klt_inj_mask.sv", "klt_hdr_store.sv", "klt_hdr_blend.sv", "klt_hdr_merge.sv", "klt_hdr.sv"]
upset = "1" if task == "upset" else "0"
output("read_slang -G UPSET=" + upset + " --blackboxed-module klt_ram_sp --top klt_hdr_lines_formal " +
       " ".join(hookup + merge) + " klt_hdr_lines_formal.sv")
--pycode-end--
hierarchy -top klt_hdr_lines_formal
cutpoint -blackbox
prep -flatten -top klt_hdr_lines_formal

[files]
--pycode-begin--
for path in open("formal/klt_safety_hookup.f").read().split():
  output(path)
--pycode-end--
rtl/common/klt_pix_if.sv
rtl/common/klt_exp_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/klt_skid.sv
rtl/common/klt_inj_mask.sv
rtl/hdr/klt_hdr_store.sv
rtl/hdr/klt_hdr_blend.sv
rtl/hdr/klt_hdr_merge.sv
rtl/hdr/klt_hdr.sv
formal/klt_hdr_lines_formal.sv
