# Malformed frames at 64-pixel lines, 2 to 4 lines a frame, with the real
# 1,024-pair buffer. Sensor beats (valid, SOF, tlast, tkeep, exposure index,
# data), grants, outside drops, output stalls, test frame starts (at any time,
# with any pattern) and injection requests are free, and so is the exposure
# count, which holds still while a frame is in flight. The sequencer runs and
# never restarts or flushes. The harness judges each granted frame from the
# beats that leave the buffer head (an early frame SOF judges it when it
# reaches the head) by the line, exposure and stagger rules, with its own word
# counts, and numbers frames by their grants. A drop takes the frame from its
# grant on, the beat leaving the head in the drop cycle included. For a
# watched frame (any of the first four, of one, two or three exposures),
# MALFORMED and the abort pulse exactly in the cycle after the beat that
# makes it malformed, and frame_end exactly after the last beat of a
# well-formed one that was not dropped; neither pulses otherwise. After a drop
# no beat reaches the output until the next frame SOF passes. A beat with an
# index of E or more raises MALFORMED in the next cycle and never reaches the
# output. The pool rule cannot fail at this size (at most
# 64 words a pool), so the checker's room counts are only tied to the word
# counts. Unbounded proof by k-induction, with invariants that tie the judge
# to the checker state.
#   prove  k-induction, depth 20
#   reach  cover, depth 48: a quad, an SOF order and an index malformation
#          of staggered frames, so the proof is not vacuous at E > 1, and a
#          drop in the cycle in which a granted SOF of such a frame leaves
[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 20
reach: mode cover
reach: depth 48

[engines]
smtbmc yices

[script]
prove: read_slang --top klt_ingress_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_exp_if.sv klt_fault_if.sv klt_frame_if.sv klt_seq_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_inj_mask.sv klt_ingress_gen.sv klt_ingress.sv klt_ingress_formal.sv
reach: read_slang -D REACH --top klt_ingress_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_exp_if.sv klt_fault_if.sv klt_frame_if.sv klt_seq_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_1r1w.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_fifo.sv klt_inj_mask.sv klt_ingress_gen.sv klt_ingress.sv klt_ingress_formal.sv
prep -top klt_ingress_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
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
formal/klt_ingress_formal.sv
