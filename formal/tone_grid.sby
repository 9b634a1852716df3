# Tone grid banks and swap rule on the real grid module at 64x16 frames, with
# its RAMs and node selection cut, so read data, corrections, double-bit
# errors and the lookup rows are free. Two zone grids, 2 x 2 and 3 x 3 zones
# of 4 x 4 quads (the last zone row of the second lies below the frame), may
# change while the module is idle between frames. Grants, starts, the
# in-flight flag, test edges, flushes, stalls, lookups and injections are
# free, under the unit's input contract: a grant only to an idle module
# between frames, one frame start per grant, statistics in quad order inside
# a frame. A reference of the swap
# rule, which ends a pass at the write of its last node address, shows that
# reads come only from the valid bank in use (cache loads and the builder's
# gp) and only from node rows that its pass wrote, writes go only to the
# other bank, the one the pass took at its start, and the banks swap only at
# a grant after an eligible pass. Task prove is an unbounded proof by
# k-induction at depth 16. Task cover reaches swaps into both banks and with
# each zone grid, both readers, a grant after a spoiled pass, a grid fault,
# a swap of a pass that a start did not spoil, a start on an eligible pass
# with the in-flight flag high and low and the swap of a pass that such a
# start left alone, at 8x4 frames of 2 x 2 quad zones within 110 steps. The frames hold one zone row, because two rows
# of such small zones come faster than the builder and spoil the pass.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 110

[engines]
smtbmc yices

[script]
--pycode-begin--
sources = ["klt_pkg.sv", "klt_secded_pkg.sv", "klt_tone_if.sv", "klt_secded_enc.sv", "klt_secded_dec.sv",
           "klt_ram_sp.sv", "fakeram7_128x64.sv", "klt_inj_mask.sv", "klt_tone_zones.sv", "klt_tone_build.sv",
           "klt_tone_cache_axis.sv", "klt_tone_cache.sv", "klt_tone_grid.sv", "klt_tone_grid_formal.sv"]
settings = "-G QUAD_COLS=4 -G QUAD_ROWS=2 -G ZONE_SIZE=2 " if task == "cover" else ""
output("read_slang " + settings + "--blackboxed-module klt_ram_sp --blackboxed-module klt_tone_cache_axis " +
       "--top klt_tone_grid_formal " + " ".join(sources))
--pycode-end--
hierarchy -top klt_tone_grid_formal
cutpoint -blackbox
prep -flatten -top klt_tone_grid_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_tone_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/klt_inj_mask.sv
rtl/tone/klt_tone_zones.sv
rtl/tone/klt_tone_build.sv
rtl/tone/klt_tone_cache_axis.sv
rtl/tone/klt_tone_cache.sv
rtl/tone/klt_tone_grid.sv
formal/klt_tone_grid_formal.sv
