# Reference fetch at 64-pixel lines (4 or 8 beats a row), even heights of 2
# to 16, free format, bases below 16 KB, strides of a row to a row plus 240
# bytes, response limits of 0 to 7, 16-beat FIFOs and a ledger of 4 bursts.
# Frame starts, flushes, resets, answered rows, ARREADY and every R channel
# input are free, and so are the states that the induction starts from. The
# harness sees R, the address handshake and the presented address one cycle
# late, through the port register, as the engine does.
#   order  unbounded, k-induction at depth 4: each reference row's beats are
#          granted exactly once, in address order, cut at 16 beats, 4 KB
#          pages and the row end, never before the row is answered on the
#          link, and leave on AR as granted, one address at a time
#   beats  unbounded, k-induction at depth 2: every R beat taken is pushed
#          into the FIFO of its burst's plane, never into a full one, unless
#          it falls in the quiet wait, breaks the burst's length, has no
#          address taken before it, answers an error, or belongs to a burst
#          granted before a flush, a frame start or an error response; the
#          faults, read_error, the grants and the quiet wait follow the same
#          model, the wait counting only once no address is presented, and a
#          frame started in the cycle of a flush grants nothing
#   reach  cover, depth 40: both planes pushed, a row and a page cut, a
#          dropped beat, each fault and read_error, all ledger places in use,
#          an address taken in the quiet wait and the wait ending after it,
#          ref_done and a start with a reference in a flush cycle
[tasks]
order
beats
reach

[options]
order: mode prove
order: depth 4
beats: mode prove
beats: depth 2
reach: mode cover
reach: depth 40

[engines]
order: smtbmc yices
beats: smtbmc bitwuzla
reach: smtbmc yices

[script]
order: read_slang -D CHECK_ORDER --top klt_tnr_fetch_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_fault_if.sv klt_tnr_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_crc32.sv klt_inj_mask.sv klt_tnr_fetch_cut.sv klt_tnr_fetch_ledger.sv klt_tnr_fetch_unpack.sv klt_tnr_fetch.sv klt_tnr_fetch_formal.sv
beats: read_slang -D CHECK_BEATS --top klt_tnr_fetch_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_fault_if.sv klt_tnr_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_crc32.sv klt_inj_mask.sv klt_tnr_fetch_cut.sv klt_tnr_fetch_ledger.sv klt_tnr_fetch_unpack.sv klt_tnr_fetch.sv klt_tnr_fetch_formal.sv
reach: read_slang -D REACH --top klt_tnr_fetch_formal klt_pkg.sv klt_secded_pkg.sv klt_pix_if.sv klt_fault_if.sv klt_tnr_if.sv klt_secded_enc.sv klt_secded_dec.sv klt_ram_sp.sv fakeram7_64x21.sv fakeram7_64x25.sv fakeram7_64x28.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_256x34.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv klt_fifo_pair.sv klt_crc32.sv klt_inj_mask.sv klt_tnr_fetch_cut.sv klt_tnr_fetch_ledger.sv klt_tnr_fetch_unpack.sv klt_tnr_fetch.sv klt_tnr_fetch_formal.sv
prep -top klt_tnr_fetch_formal
flatten

[files]
rtl/common/klt_pkg.sv
rtl/common/klt_secded_pkg.sv
rtl/common/klt_pix_if.sv
rtl/common/klt_fault_if.sv
rtl/common/klt_tnr_if.sv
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
rtl/common/klt_fifo_pair.sv
rtl/common/klt_crc32.sv
rtl/common/klt_inj_mask.sv
rtl/tnr/klt_tnr_fetch_cut.sv
rtl/tnr/klt_tnr_fetch_ledger.sv
rtl/tnr/klt_tnr_fetch_unpack.sv
rtl/tnr/klt_tnr_fetch.sv
formal/klt_tnr_fetch_formal.sv
