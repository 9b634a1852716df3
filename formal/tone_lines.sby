# Tone line buffer order at 64-pixel lines (32 words a row) and heights of 2
# to 30, on the real tone unit with its RAMs, luma, gains, zone sums, grid
# build, node cache, gain multiply and curve cut, so that the row and column
# counting and the pipeline that carries each beat to the odd-row RAM remain.
# Task gaps leaves the input valid, SOF and EOL flags, flushes, output stalls
# and injections free. Task full offers a pair in every cycle and never stalls
# the output, so lines and frames follow back to back. Each RAM is accessed
# by the beat at its stage, in that beat's column. For one symbolic address
# of each RAM, a shadow shows that a read finds the word of the row above,
# written in the same frame, and that no word is written again before it is
# read. Both tasks are unbounded proofs by k-induction at depth 4. Task cover
# reaches reads of both RAMs, the replayed row and a replay read after the
# next frame has begun, at 4-pixel lines within 60 steps.
[tasks]
gaps prove
full prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
--pycode-begin--
sources = ["klt_pkg.sv", "klt_secded_pkg.sv", "klt_pix_if.sv", "klt_frame_if.sv", "klt_fault_if.sv",
           "klt_tone_if.sv", "klt_secded_enc.sv", "klt_secded_dec.sv", "klt_ram_sp.sv", "fakeram7_128x64.sv",
           "fakeram7_2048x39.sv", "klt_skid.sv", "klt_inj_mask.sv", "klt_pwl.sv", "klt_recip_rom.sv",
           "klt_recip.sv", "klt_tone_rom.sv", "klt_tone_luma.sv", "klt_tone_weight.sv", "klt_tone_apply.sv",
           "klt_tone_zones.sv", "klt_tone_build.sv", "klt_tone_cache_axis.sv", "klt_tone_cache.sv",
           "klt_tone_grid.sv", "klt_tone_lines.sv", "klt_tone.sv", "klt_tone_lines_formal.sv"]
cut = ["klt_ram_sp", "klt_pwl", "klt_tone_luma", "klt_tone_weight", "klt_tone_apply", "klt_tone_zones",
       "klt_tone_build", "klt_tone_cache"]
settings = {"gaps": "-G FULL_RATE=0", "full": "-G FULL_RATE=1",
            "cover": "-G FULL_RATE=0 -G COLUMN_W=1"}.get(task, "")
output("read_slang " + settings + " " + " ".join("--blackboxed-module " + name for name in cut) +
       " --top klt_tone_lines_formal " + " ".join(sources))
--pycode-end--
hierarchy -top klt_tone_lines_formal
cutpoint -blackbox
prep -flatten -top klt_tone_lines_formal

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_frame_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_tone_if.sv
rtl/common/klt_secded_enc.sv
rtl/common/klt_secded_dec.sv
rtl/common/klt_ram_sp.sv
rtl/common/models/fakeram7_128x64.sv
rtl/common/models/fakeram7_2048x39.sv
rtl/common/klt_skid.sv
rtl/common/klt_inj_mask.sv
rtl/common/klt_pwl.sv
rtl/common/klt_recip_rom.sv
rtl/common/klt_recip.sv
rtl/tone/klt_tone_rom.sv
rtl/tone/klt_tone_luma.sv
rtl/tone/klt_tone_weight.sv
rtl/tone/klt_tone_apply.sv
rtl/tone/klt_tone_zones.sv
rtl/tone/klt_tone_build.sv
rtl/tone/klt_tone_cache_axis.sv
rtl/tone/klt_tone_cache.sv
rtl/tone/klt_tone_grid.sv
rtl/tone/klt_tone_lines.sv
rtl/tone/klt_tone.sv
formal/klt_tone_lines_formal.sv
