# Stagger rules at the input checker, 64-pixel lines (32 words a row) and
# heights of 16 to 2160, with two exposures (e2) and three (e3). The checker is
# the real RTL with its buffer RAM cut, so every beat that reaches the head is
# free. The sequencer inputs, flushes, test frame starts, injections and
# output stalls are free. Every beat that the checker offers to the merge unit
# keeps the exposure and stagger rules of the interface specification
# (section "Staggered exposures"), measured from the beats the merge unit has
# taken since its last flush. A SOF of exposure 0 may come at any time and
# must not end a line, and no other beat comes outside a frame. These are the
# rules that the stagger store proof (hdr_store) assumes at the merge unit.
# Tasks e2 and e3 are unbounded proofs by k-induction at depth 3. Task cover
# reaches the odd row of the last exposure and the end of a frame with three
# exposures at 4-pixel lines and heights from 2, within 40 steps.
[tasks]
e2 prove
e3 prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
--pycode-begin--
sources = ["klt_pkg.sv", "klt_secded_pkg.sv", "klt_exp_if.sv", "klt_fault_if.sv", "klt_frame_if.sv",
           "klt_seq_if.sv", "klt_secded_enc.sv", "klt_secded_dec.sv", "klt_ram_1r1w.sv", "klt_ram_sp.sv",
           "fakeram7_64x21.sv", "fakeram7_64x25.sv", "fakeram7_64x28.sv", "fakeram7_128x64.sv",
           "fakeram7_256x32.sv", "fakeram7_256x34.sv", "fakeram7_64x256.sv", "fakeram7_256x256.sv",
           "fakeram7_2048x39.sv", "klt_fifo_pair.sv", "klt_fifo.sv", "klt_inj_mask.sv", "klt_ingress_gen.sv",
           "klt_ingress.sv", "klt_hdr_rules_formal.sv"]
settings = {"e2": "-G EXPOSURES=2", "e3": "-G EXPOSURES=3",
            "cover": "-G EXPOSURES=3 -G COLUMN_W=1 -G MIN_HEIGHT=2"}.get(task, "")
output("read_slang " + settings + " --blackboxed-module klt_ram_sp --blackboxed-module klt_ram_1r1w" +
       " --top klt_hdr_rules_formal " + " ".join(sources))
--pycode-end--
hierarchy -top klt_hdr_rules_formal
cutpoint -blackbox
prep -flatten -top klt_hdr_rules_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_exp_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_seq_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_1r1w.sv
rtl/common/klt_ram_sp.sv
rtl/common/models/fakeram7_64x21.sv
rtl/common/models/fakeram7_64x25.sv
rtl/common/models/fakeram7_64x28.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_256x32.sv
rtl/common/models/fakeram7_256x34.sv
rtl/common/models/fakeram7_64x256.sv
rtl/common/models/fakeram7_256x256.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/klt_fifo_pair.sv
rtl/common/klt_fifo.sv
rtl/common/klt_inj_mask.sv
rtl/ingress/klt_ingress_gen.sv
rtl/ingress/klt_ingress.sv
formal/klt_hdr_rules_formal.sv
