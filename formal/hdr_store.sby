# Stagger store order at 64-pixel lines (32 words a row) and heights of 16 to
# 2160, with two exposures (e2) and three (e3). The merge unit is the real RTL
# with its RAMs cut, so read data is free. The beats it takes from its skid
# buffer follow the exposure and stagger rules of the interface specification
# (section "Staggered exposures") and are otherwise free. A SOF of exposure 0
# may come at any time, and flushes, output stalls and injections are free.
# Every write and read goes to the bank and address of the pool map. For one
# symbolic word of the store, a shadow shows that a read finds the word its
# beat needs, written in this frame, that no word is overwritten before both
# rows of its quad have read it, and that every word written in a frame has
# been read by its end. Tasks e2 and e3 are unbounded proofs by k-induction at
# depth 3. Task cover reaches a read from each row of a quad and the end of a
# frame that wrote the symbolic word, with three exposures at 4-pixel lines
# and heights from 2, within 40 steps.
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
smtbmc yices

[script]
--pycode-begin--
sources = ["klt_pkg.sv", "klt_secded_pkg.sv", "klt_pix_if.sv", "klt_exp_if.sv", "klt_lines_if.sv",
           "klt_fault_if.sv", "klt_frame_if.sv", "klt_secded_enc.sv", "klt_secded_dec.sv", "klt_ram_sp.sv",
           "fakeram7_2048x39.sv", "klt_skid.sv", "klt_inj_mask.sv", "klt_hdr_store.sv", "klt_hdr_blend.sv",
           "klt_hdr_merge.sv", "klt_hdr.sv", "klt_hdr_store_formal.sv"]
settings = {"e2": "-G EXPOSURES=2", "e3": "-G EXPOSURES=3",
            "cover": "-G EXPOSURES=3 -G COLUMN_W=1 -G MIN_HEIGHT=2"}.get(task, "")
output("read_slang " + settings + " --blackboxed-module klt_ram_sp --top klt_hdr_store_formal " + " ".join(sources))
--pycode-end--
hierarchy -top klt_hdr_store_formal
cutpoint -blackbox
prep -flatten -top klt_hdr_store_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_exp_if.sv
rtl/common/klt_lines_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_frame_if.sv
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
formal/klt_hdr_store_formal.sv
