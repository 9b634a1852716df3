# Noise filter line buffer and chroma row order at 64-pixel lines (32 words a
# row) and even heights of 2 to 30, on the real filter with its feed, line
# buffer, motion pipeline and chroma row. RAMs, SECDED codes, injection masks,
# weights and blends are cut, so no data is checked. Input and reference
# valids, output stalls, flushes and the reference choice at each start are
# free; a frame starts only while the filter is idle, as the sequencer grants
# it. Task prove, unbounded by k-induction at depth 4: the feed drives the
# line buffer row by row, every window row of input row r is row r - 2, r - 1
# or r mirrored at the edges and comes from the RAM written with it in this
# frame (or from the input word), no RAM in the window is written, the output
# words pass the motion stage in order, and for one symbolic column the chroma
# row word is read only after the even row above wrote it in this frame, is
# never written again before that read, and no cycle both reads and writes
# the chroma row. A flush in the cycle of a start leaves the feed idle and
# the frame unfiltered. Task cover reaches a read of the watched word, one in
# the generated last row, a second frame and a start with a reference in a
# flush cycle, at 4-pixel lines within 40 steps.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
--pycode-begin--
sources = ["klt_pkg.sv", "klt_secded_pkg.sv", "klt_pix_if.sv", "klt_fault_if.sv", "klt_secded_enc.sv",
           "klt_secded_dec.sv", "klt_ram_sp.sv", "fakeram7_64x21.sv", "fakeram7_64x25.sv",
           "fakeram7_64x28.sv", "fakeram7_128x64.sv", "fakeram7_256x32.sv", "fakeram7_256x34.sv",
           "fakeram7_64x256.sv", "fakeram7_256x256.sv", "fakeram7_2048x39.sv", "klt_skid.sv", "klt_inj_mask.sv", "klt_linebuf.sv",
           "klt_tnr_weight.sv", "klt_tnr_blend.sv", "klt_tnr_motion.sv", "klt_tnr_chroma.sv",
           "klt_tnr_filter.sv", "klt_tnr_lines_formal.sv"]
cut = ["klt_ram_sp", "klt_secded_enc", "klt_secded_dec", "klt_inj_mask", "klt_tnr_weight", "klt_tnr_blend"]
settings = "-G COLUMN_W=1" if task == "cover" else ""
output("read_slang " + settings + " " + " ".join("--blackboxed-module " + name for name in cut) +
       " --top klt_tnr_lines_formal " + " ".join(sources))
--pycode-end--
hierarchy -top klt_tnr_lines_formal
cutpoint -blackbox
prep -flatten -top klt_tnr_lines_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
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
rtl/common/klt_skid.sv
rtl/common/klt_inj_mask.sv
rtl/common/klt_linebuf.sv
rtl/tnr/klt_tnr_weight.sv
rtl/tnr/klt_tnr_blend.sv
rtl/tnr/klt_tnr_motion.sv
rtl/tnr/klt_tnr_chroma.sv
rtl/tnr/klt_tnr_filter.sv
formal/klt_tnr_lines_formal.sv
