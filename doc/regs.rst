Register block
==============

``klt_regs`` is the APB4 slave of Kloten-ISP. It holds every configuration
register and the two tables in three places: the staging that you write, the
committed set that the pixel units read, and backups of the committed set. It
moves configuration from staging to the units with the commit, keeps every
stored word under SECDED, scrubs it, and enforces the lock. The register map,
the APB rules and the commit as seen from the host are in :doc:`interface`.
This document adds what the block does inside and the outcome of every case
that the host cannot see directly.

Storage
-------

Every configuration register is a 32-bit word with 7 Hsiao check bits
(``klt_secded_enc`` and ``klt_secded_dec`` with ``CHECK_W`` of 7). Bits that
the map does not list are stored as 0. There are 212 configuration words,
numbered in address order from ``FRAME_SIZE`` (slot 0) to ``TNR_CHROMA[8]``
(slot 211).

==========  ===============================================================
slots       registers
==========  ===============================================================
102 to 116  ``Y_BASE_LO`` to ``EXPECT_STATS``, slot ``s`` at offset
            0x600 + 4 (``s`` - 102), ``DMA_CTRL`` in slot 112
117 to 120  ``Y_BASE2_LO``, ``Y_BASE2_HI``, ``UV_BASE2_LO`` and
            ``UV_BASE2_HI``
121         ``WDG_CTRL``
127         ``LOCK``
128 to 141  ``HDR_CTRL`` to ``HDR_BLACK_B[2]``
142 to 189  ``TONE_CTRL`` to ``TONE_CURVE[32]``, slot ``s`` at offset
            0x900 + 4 (``s`` - 142)
190 to 192  ``EXPECT_Y2``, ``EXPECT_UV2`` and ``EXPECT_STATS2``
193         ``TNR_CTRL``
194 to 202  ``TNR_LUMA[0]`` to ``TNR_LUMA[8]``
203 to 211  ``TNR_CHROMA[0]`` to ``TNR_CHROMA[8]``
==========  ===============================================================

Slot numbers follow the offsets, so a register added inside the map moves
every slot above it. Take a slot number from ``slot_of`` in
``klt_regs_pkg`` wherever a later register could move it.

Each slot exists four times:

=========  =================================  ===============================
set        content                            storage
=========  =================================  ===============================
working    written by the host, read back by  single-port RAM of 212 words of
           the host, the source of a commit   39 bits behind ``klt_ram_sp``
backup     the set of the latest commit,      single-port RAM of 212 words of
           written by its stage pass          39 bits behind ``klt_ram_sp``
reserve    a second copy of the latest        flops, so that a grant can copy
           committed set, written by the      every word in one cycle
           apply pass of a commit after
           every staging word has passed
           its check
shadow     the set in force, decoded          flops, each word with its own
           continuously into ``cfg_out``      decoder
=========  =================================  ===============================

Outside a commit the backup and the reserve hold the same content. From the
end of a stage pass to the end of its apply pass the backup holds the staged
set and the reserve still the committed one (see `Staged set`_). The shadow
equals the reserve, except between the end of a commit and the next grant,
when it still holds the previous set. The reserve and the shadow take their
encoded reset values in reset. The RAM contents are not reset: the hardware
pass after reset writes both RAMs (see `Hardware pass after reset`_).

Each register RAM holds 8,268 bits, and the RAM wrapper builds it from two
``fakeram7_128x64`` macros, two rows of 128 words in one column, of which 39
bits are used. This is the tiling of least area for 212 words. Up to 192
words the wrapper chose six ``fakeram7_64x21`` macros (three rows by two
columns), and a fourth row of them would take more area with its halos
than the two larger macros. The sets have room for 44 more slots before a
third row is needed. The reserve and the shadow set hold 8,268 bits of flops
each.

The tables have a staging copy and a backup copy in ``klt_ram_sp``, with 8
check bits on each word. The active copies live in the shading and colour
units and are written through ``klt_tbl_if``.

=========  =====  =====  ========  =============================================
table      banks  words  data      host word ``w`` maps to
=========  =====  =====  ========  =============================================
shading    8      273    30 bits   channel ``c``, word ``w`` of the channel:
                                   bank ``2c + (w >= 273)``, address ``w`` or
                                   ``w - 273``
gamma      2      256    24 bits   bank ``w mod 2``, address ``w / 2``
=========  =====  =====  ========  =============================================

The bank numbers equal the lanes of ``shd_tbl`` and ``gam_tbl``. Every bank (10,374
bits for shading, 8,192 bits for gamma) is above the flop limit of the RAM
wrapper, so each is a RAM.

A pass over the active copy counts transfers. Each transfer writes one word
into every lane, and the banks form groups of as many banks as there are
lanes (one group of eight for shading and one of two for gamma). The
group of a transfer is taken from the low bits of its count and the bank
address from the remaining bits, so the number of banks and the number of
lanes must both be powers of two. ``klt_regs_table`` stops elaboration with an
error when they are not.

Shadow decoding
---------------

Each shadow word has its own decoder, and the corrected data is registered
into ``cfg_out`` in every cycle. The decoders take the value that the shadow
word will hold after the current edge, so ``cfg_out`` changes in the same
cycle as the shadow: a shadow load at a grant in cycle *t* shows on
``cfg_out`` in cycle *t+1*. A scrub repair of a shadow word writes a fresh
codeword, so its data is taken from the scrubber's own decoder instead of
being encoded and decoded again. A single-bit error in a shadow word never
reaches ``cfg_out``. A double-bit error raises ``ECC_CONFIG`` in every cycle
in which the word holds it.

Every field of ``cfg_out`` is a copy of bits of one shadow word, except for
those set from the exposure count and the clamped tone fields.
``HDR_CTRL.EXPOSURES`` gives the exposure count ``E`` in
``cfg_out.hdr.exposures``, ``cfg_out.ingress.exposures`` and
``cfg_out.dma.exposures``, where a field of 0 gives 1, and
``cfg_out.frontend.linear_input`` is set when ``E`` is 2 or 3.

The tone fields are limited to the ranges that :doc:`tone` gives them:

=====================  ======================  ===============================
field of ``cfg_out``   register field          decoded value
=====================  ======================  ===============================
``tone.strength``      ``TONE_CTRL[8:0]``      the field, 256 above 256
``tone.alpha``         ``TONE_CTRL[20:16]``    the field, 16 above 16
``tone.zone_cols``     ``TONE_ZONE_X[5:0]``    1 for 0, 32 above 32
``tone.zone_rows``     ``TONE_ZONE_Y[4:0]``    1 for 0, 18 above 18
``ingress.test_pair``  ``TONE_CTRL[8:0]``,     1 when the field is not 0, or
                       ``TNR_CTRL[0]``,        when both bits are set
                       ``DMA_CTRL[2]``
=====================  ======================  ===============================

The range weights are taken byte by byte, entry ``n`` from byte ``n mod 4``
of ``TONE_RANGE[n / 4]``. The noise filter weights are taken two to a word,
entry ``n`` from bits [8:0] (even ``n``) or [24:16] (odd ``n``) of
``TNR_LUMA[n / 2]`` into ``cfg_out.tnr.luma_table`` and of ``TNR_CHROMA[n /
2]`` into ``cfg_out.tnr.chroma_table``. They are not clamped: an entry above
256 reaches ``cfg_out`` as written, and the filter takes it as 256 (see
:doc:`tnr`). ``TNR_CTRL`` gives ``enable``, ``chroma_enable`` and ``shift``,
``DMA_CTRL.ALTERNATE`` gives ``cfg_out.dma.alternate``, and the second bases
give ``cfg_out.dma.y_base2`` and ``uv_base2`` as the first set does. The
compression knees (``CMP_KNEE_A`` and ``CMP_KNEE_B``) decode into
``cfg_out.tone.cmp_x``, ``cmp_y`` and ``cmp_slope``. A read of ``HDR_CTRL``,
``TONE_CTRL``, ``TONE_ZONE_X`` or ``TONE_ZONE_Y`` returns the fields as
written.

Between the end of a commit and the next grant the reserve holds the new set
and the shadow the previous one. A shadow word repaired in that time, by the
scrubber or by a recovery repair, takes the new committed value, so
``cfg_out`` and ``safety_cfg`` mix the two sets until the grant reloads every
shadow word. No frame is in flight then. The watchdog window, the progress
limit and the fault masks of the repaired word act at once.

APB timing
----------

``prdata``, ``pready`` and ``pslverr`` come from flops, and so do the
requests to the safety manager (``start``, ``stop``, ``test_request``,
``wdg_service``, ``irq_clear``, ``fault_clear``, ``irq_enable`` and the
injection requests). No output of ``klt_regs`` depends on an input without a
flop between them.

An access acts in its first access cycle without a wait. A write completes in
the next cycle and a read one cycle later, so without waits a write completes
in the second cycle of the access phase and a read in the third, whatever its
kind and whether it ends in PSLVERR. In the cycle in which a read acts, a
configuration register read takes the working RAM and a table read takes the
staging bank. In the next cycle the block decodes the RAM word, or samples
the direct register, into ``prdata``. The interface specification lists the
cycle in which each kind of write takes effect.

An access waits with ``pready`` low while its store is owned by a pass:

* a configuration register access while the hardware pass writes the register
  RAMs (the first 212 cycles after reset);
* a table access during the hardware pass after reset (``STATUS.INIT_BUSY``),
  during the stage and apply passes of a commit (for reads, because writes
  end in PSLVERR at once), and during the repair pass of a recovery and the
  restore pass of a table backup;
* a write to ``CTRL`` with ``COMMIT`` or ``START`` set while ``INIT_BUSY`` is
  set.

Direct registers never wait. The longest wait is the hardware pass, about 585
cycles. A pass of a commit holds a table read for at most 300 cycles.

A write that sets ``START`` or ``TEST`` without ``STOP`` before any commit has
completed ends in PSLVERR, even when it also sets ``COMMIT``, and has no
effect. A write that sets ``STOP`` together with ``START`` or ``TEST`` is
taken as a stop alone. An accepted ``TEST`` reaches the safety manager as a
one-cycle ``test_request``, which queues the test frame (see :doc:`safety`). A
``COMMIT`` written while a commit is pending adds nothing. A write to
``WDG_SERVICE`` with any value other than 0x5AA5C33C is ignored.

The address is decoded one cycle ahead. In every cycle the block registers
the decode of ``paddr`` (the access kind, the configuration slot and its bit
mask, the lock and read-only flags, and the table bank and word), and the
access phase works from these registers. APB4 holds ``paddr`` from the setup
phase to the end of the access, so the registered decode is always that of
the current access, including an access that waits through reset. Write data
and ``pstrb`` are checked when the access acts. A request to a register or
table RAM is built from the checks of its own kind (``pstrb``, ``BUSY``, the
lock and the owner of the RAM) and never from the ``INJ_CTRL`` range check,
so ``pwdata`` reaches the RAMs only as data and stays off the scrub write of
the shadow words, which waits on the host's claim of the working RAM.
``IRQ_ENABLE`` and ``INJ_CTRL`` take ``pwdata`` in the completing cycle,
which APB4 also holds. Note that a master that raises ``penable`` without a
setup phase, or changes ``paddr`` between the phases, breaks the protocol and
gets the decode of the previous address.

Write data is masked to the listed bits and encoded before it is stored. A
read of a configuration register returns the corrected working word. A read
of a word whose working copy has a double-bit error returns the stored data
bits and ``pslverr`` is not set. You find the error in
``FAULT_STATUS.ECC_STAGING`` once the scrubber has passed the word.

Register RAM ports
------------------

Each register RAM has one port, and every user asks for it cycle by cycle.

===========  ======================================  =========================
RAM          users, highest priority first           when a lower user loses
===========  ======================================  =========================
working      host write or read; the hardware pass;  the pass or the scrubber
             a write-back of a commit pass or of     waits for the next free
             the scrubber; a read of a commit pass   cycle
             or of the scrubber
backup       the hardware pass; the restore walk; a  the read waits; a commit
             write of a commit pass or of the        pass reads nothing in a
             scrubber; a read of a commit pass or    cycle in which it writes
             of the scrubber                         the backup
===========  ======================================  =========================

The host never writes the working RAM during a commit, because such writes
end in PSLVERR, so a commit pass meets only host reads.

A commit pass runs as a pipeline. It reads a slot in every cycle in which the
port is free, decodes the word in the next cycle into registers, and writes
the results in the cycle after that. A pass that must write the working RAM
(a stage pass write-back) waits while the host reads. The word that it read
in the cycle before is then lost, because the host read replaces the RAM
output, and that slot is read again. The stage and apply passes each take
212 cycles and one more for every host read that meets their read.

The scrubber works on one slot at a time in three steps: read both RAMs,
decode the words, and write back. It reads the next slot in its write-back
step when that step writes nothing, so a clean slot takes two cycles. A pass
starts only in a cycle in which the scrubber waits in its read step, so a
write-back of the scrubber never lands on a word that a pass has written. A
working word that the host writes after the scrubber read it is not written
back.

A pass that waits for the register sets (the stage pass of a pending commit,
its apply pass with ``commit_allow``, a repair request, or a pending table
restore with ``commit_allow``) is registered, and from the next cycle the
scrubber reads no further slot. The scrubber finishes the step that it has begun, and the pass
starts in the cycle after its write-back. A pass therefore starts at most 4
cycles after its request, or 3 when no host access takes the working RAM in
the write-back step, and ``klt_regs_chk`` asserts the bound of 4. The start is
not taken in the write-back step itself because the repair load of every
shadow word would then wait on the host access of that cycle, which does not
meet timing.

Commit
------

Writing ``CTRL.COMMIT`` sets ``STATUS.BUSY``. A commit runs two passes, and
registers and both tables take part in each pass at once. The stage pass
starts as soon as the register scrubber has finished its current step, with
or without a frame in flight, because it reads only staging and writes only
the backups, which the pipeline never reads. The apply pass waits until the
sequencer allows it (no frame in flight and every pixel unit idle, see
:doc:`safety`), so the reserve and the active tables change only while the
pipeline is idle.

=======  ====================================================================
pass     work
=======  ====================================================================
stage    Every working word is decoded and written, re-encoded, into the
         backup, one word a cycle (212 cycles). A corrected working word is
         also written back into the working RAM. Every table staging word is
         decoded and written into the table backup, all banks of a table in
         parallel (273 cycles for shading, 256 for gamma).
apply    Started only when the stage pass found no double-bit error in
         staging. Every backup word is decoded and written into the reserve,
         one a cycle. The table backups are decoded and written into the
         active copies through ``klt_tbl_if``, all banks of a table in
         parallel: shading as 273 transfers of 8 lanes, gamma as 256
         transfers of 2 lanes in ascending word order.
=======  ====================================================================

Without host reads each pass takes about 276 cycles, set by the shading
banks. Host reads of configuration registers slow only the register part. A
read acts in at most every fourth cycle, and each read that takes the working
RAM from a pass costs the pass a cycle, so back-to-back reads stretch the
register part to about 287 cycles. With the wait for the scrubber's step,
each pass ends at most 300 cycles after it is requested, as long as the units
keep ``ready`` high on their table ports while idle.

A commit that is pending at a frame end therefore holds the next frame for at
most 300 cycles after ``commit_allow`` rises, provided its stage pass has
ended by then. This is the case when ``COMMIT`` completes at least 300 cycles
before ``commit_allow`` rises, for example when you commit after the grant of
a frame. A commit written later adds the rest of its stage pass to the hold.
With ``commit_allow`` high at the ``COMMIT`` write, a commit ends at most 600
cycles after the write. The unit testbench measures these cycles:

========================================================  ==================
commit                                                    cycles
========================================================  ==================
``COMMIT`` to the end of the stage pass                   279 to 280
``commit_allow`` to ``commit_done``, with one register,   279
a gamma word or a shading word changed
``commit_allow`` to ``commit_done``, with back-to-back    288 to 291
host reads through the apply pass in each of the four
phases against it
``COMMIT`` to ``commit_done`` with ``commit_allow``       556 to 557
high: clean, repairing a locked working word, falling
back to staging in the apply pass, or with a host read
in every fifth cycle of the stage pass
as above, with back-to-back host reads through the stage  567 to 568
pass in each of the four phases against it
``COMMIT`` to ``commit_failed``                           492
========================================================  ==================

The apply pass cannot start before the stage pass has ended, because a
staging error found late in the stage pass must still leave the whole old set
in force. At the end of the commit ``STATUS.COMMITTED`` is set,
``STATUS.COMMIT_FAILED`` is cleared, the sequencer gets ``commit_done`` and
the shadow set is marked for loading at the next grant. At that grant all 212
shadow words take the reserve in one cycle. The safety manager also pulses
``ctl.grant`` at a test start, so a test frame is generated with the
committed set. Such a grant may meet a stage pass, which leaves the reserve
alone. No commit can complete before the test frame's own grant, and that
second pulse finds no new set and loads nothing. Tables need no step at the
grant, because their active copies were written while the pipeline was idle
and no frame can start before the grant.

A double-bit error in a staging word during the stage pass cancels the
commit. The pass runs to its end, and then:

* a restore walk writes every reserve word into the backup RAM, one a cycle
  (212 cycles), so the backup holds the latest committed set again;
* ``STATUS.COMMIT_FAILED`` is set and ``commit_failed`` is pulsed; the
  ``ECC_STAGING`` fault was raised when the word was read;
* a restore pass is made pending for the table backups, which rewrites them
  from the active copies (see `Scrubbing`_). It reads the units through
  ``klt_tbl_if``, so it waits for ``commit_allow``, and it holds the next
  grant until it ends (277 cycles measured).

A cancelled commit ends at most 600 cycles after the ``COMMIT`` write. The
shadow, the reserve and the active tables are never written by a cancelled
commit, so the pipeline keeps the whole previous set. A backup word upset
during the restore walk before the walk reaches it is rewritten without a
report.

A locked working word (see `Lock`_) with a double-bit error does not cancel
the commit. The stage pass takes the reserve word instead, writes it back
into the working word and raises ``ECC_STAGING``.

If a backup word shows a double-bit error during the apply pass (an upset
after the stage pass wrote it), the apply pass uses the working word at the
same slot instead, which it reads together with the backup word. Staging
cannot change while ``BUSY`` is set, so this is the same content.
``ECC_BACKUP`` is raised. The apply pass rewrites a register backup word at
once. A table backup word is found later by the scrubber and restored from
the active copy. A working word upset during the apply pass is not used and
is reported by the scrubber afterwards.

Staged set
~~~~~~~~~~

From the end of a clean stage pass to the end of its apply pass, which can
last a frame, the backups hold the staged set while the reserve and the
active tables hold the committed set. The staged set equals the working
registers and the table staging, because writes end in PSLVERR while
``BUSY`` is set. Whatever happens in this time, the apply pass writes the
whole staged set, or the commit keeps the whole committed set in force.

=======================  ====================================================
request                  outcome while a staged set waits
=======================  ====================================================
host read                served as at any other time, from the working RAM
                         or the table staging, so it returns the staged value
host write               ends in PSLVERR
register scrubber        a backup word with a double-bit error is rewritten
                         from the working word; a reserve word with one is
                         not rewritten, because the apply pass rewrites every
                         reserve word from the backup; a shadow word with one
                         is rewritten from the reserve, and left to the next
                         grant when the reserve word is bad too
table scrubber           a backup word with a double-bit error is rewritten
                         from its staging word, and no restore pass is made
                         pending
recovery repair          its walk follows the register scrubber's rules
                         above, and it leaves the active tables alone; the
                         apply pass, which follows once the sequencer allows
                         it, rewrites them
restore pass             does not start; the end of the apply pass drops a
                         restore that was pending before the stage pass,
                         because the stage pass rewrote both table backups
grant                    the sequencer gives none while ``BUSY`` is set; a
                         test start loads the committed set
=======================  ====================================================

The faults are reported as at any other time. After a cancelled commit the
table backups hold part of the cancelled set until its restore pass ends, and
a recovery repair in that time leaves the active tables alone as well.

Lock
----

``LOCK.LOCK`` takes effect when a commit that carries it completes. From then
until reset, an APB write to a locked register (marked L in the register map)
ends in PSLVERR. A cancelled commit never sets the lock. Because a locked
working word cannot be rewritten by the host, it is repaired from the reserve
when it takes a double-bit error, by the scrubber or by the stage pass. The
fault therefore clears like any other single fault, with the next clean
frame.

Scrubbing
---------

The register scrubber visits the slots 0 to 211 in turn. For each slot it
reads the working and backup words, decodes them in the next cycle, and in
the write-back step decodes the reserve and shadow words and writes back what
the table below asks for. When the write-back step writes no RAM word and the
host leaves the working RAM free, it also reads the next slot, so a clean slot
takes two cycles and a lap 424. A host access in the write-back step costs
the next slot its own read cycle. Because an APB write takes three cycles, a
host that writes configuration registers back to back holds every slot to
three cycles. The walked slot is held both as a number
and as a one-hot vector, which selects the reserve and shadow words without a
compare. The reserve word of the walked slot is held in flops both as stored
and decoded, so the write decisions of a step do not wait for its decoder.
The scrubber stops during the stage and apply passes of a commit,
and each pass starts only between two of its steps. After a commit pass the
walk starts again at slot 211, and after a repair or a cancelled commit at
slot 0.

The table scrubber reads one address of every staging and backup bank of a
table, and in the next cycle writes back each word that had a single-bit
error. When there is nothing to write back it reads the next address in that
cycle, so a lap takes 273 cycles for shading and 256 for gamma. In a cycle
that writes back, every bank without a word to write reads the next address
all the same, so that no bank port waits for the checks of the other banks.
The step that follows reads that address again. It runs only
while no pass owns the table RAMs, and it drops and repeats a step in which
the host reads or writes that table. A dropped step needs two free cycles to
be repeated, and back-to-back APB writes leave exactly two between them, so
the scrubber still moves one address every three cycles. Note that this
bound rests on the wait state of every APB write. A slave that completed
writes without it would let the host stop the table scrubbers.

The interface specification, section "Scrub laps", states the laps and the
latest cycle by which a flipped word is found. ``regs_scrub_bound`` derives
these figures from a cycle model of the scrub steps, and ``regs_scrub_laps``
measures them on the RTL.

================  =============================  ===============================
set               single-bit error               double-bit error
================  =============================  ===============================
working           written back corrected         ``ECC_STAGING``; a locked word
                                                 is rewritten from the reserve,
                                                 any other word stays until you
                                                 rewrite it
backup            written back corrected         ``ECC_BACKUP``; rewritten from
                                                 the reserve, or from the
                                                 working word while a staged
                                                 set waits
reserve           written back corrected         ``ECC_BACKUP``; rewritten from
                                                 the backup, except while a
                                                 staged set waits
shadow            written back corrected         ``ECC_CONFIG`` (from the
                                                 shadow decoder); rewritten
                                                 from the reserve, or from the
                                                 backup when the reserve word
                                                 is bad too
table staging     written back corrected         ``ECC_STAGING``; stays until
                                                 you rewrite it
table backup      written back corrected         ``ECC_BACKUP``; the backup of
                                                 that table is restored from its
                                                 active copy by a restore pass,
                                                 or the word is rewritten from
                                                 staging while a staged set
                                                 waits
================  =============================  ===============================

A working word with a double-bit error that is not locked raises
``ECC_STAGING`` each time the scrubber passes it, so the fault pair stays at
fault until you rewrite the word or clear the bit from ``PAIR_MASK``.

A restore pass is taken like an apply pass: it waits until the sequencer
allows it and holds the next grant until it ends (at most 300 cycles). It
restores both tables, and a pending restore never starts while a staged set
waits (see `Staged set`_). A word that the
unit reads back with ``rerror`` set cannot be restored. It is written into the
backup with two check bits inverted, so it stays detectable, and
``ECC_CONFIG`` is raised.

Every corrected single-bit error is counted once, on the ``corrected`` output
of ``fault``, when the corrected word is written back. The stage pass writes a
corrected working word back and the apply pass a corrected backup word, so
the scrubber does not find and count them again. The table passes write no
staging or backup word back, so a table word that a pass corrects is counted
by the table scrubber when it writes the word back, after the pass. A working
word that the host rewrote before the scrubber could write it back is not
counted, and neither is a table backup word that a stage pass rewrote.

Where requests meet
-------------------

This adds to the table in the interface specification.

=====================================  ========================================
requests on one word or resource       outcome
=====================================  ========================================
APB write on a working word that the   the APB write is stored and the
scrubber has read and not yet written  write-back is dropped
back
APB access and a scrubber or pass      the APB access takes the working RAM;
access to the working RAM              the scrubber or the pass waits a cycle
APB read and a stage pass write-back   the write-back waits; the word the
                                       pass read in the cycle before is read
                                       again
Commit or repair requested during a    the scrubber reads no further slot;
scrub step of the register sets        the pass starts in the cycle after the
                                       write-back of the step
Grant shadow load and scrub write on   the grant load is stored
one shadow word
Recovery repair and scrub write on     the repair is stored
one shadow word
APB table access and table scrubber    the APB access takes the RAM; the
                                       scrub step is dropped and repeated
APB table access and a table pass      the access waits; writes during
                                       ``BUSY`` end in PSLVERR at once
Recovery repair requested during a     the repair starts after the stage
stage pass                             pass, or after the restore walk of a
                                       cancelled commit, and before the
                                       apply pass
Recovery repair requested during an    the repair starts after the commit
apply pass                             ends
Commit pending during a repair         the commit starts after the repair
Grant and a stage pass or restore      the grant load is stored; neither
walk                                   pass writes the reserve
=====================================  ========================================

Hardware pass after reset
-------------------------

After reset the register block writes both register RAMs with the encoded
reset values, one slot a cycle (212 cycles). At the same time every staging
and backup word of both tables is written with the reset contents (shading
gain 0x1000, gamma entry *i* equal to 4 *i*, with check bits), 273 cycles for
shading and 256 for gamma. Then the active copies are written from the
backups by an apply pass. ``STATUS.INIT_BUSY`` is set and ``table_ready`` is
low on both table ports until the pass ends, about 585 cycles after reset (a
table write issued just after reset waits 583 cycles in the unit
testbench). Configuration register accesses wait until the
register RAMs are written, so an access in the first cycle after reset
completes about 213 cycles later. Table accesses and ``CTRL`` writes that set
``COMMIT`` or ``START`` wait until the whole pass ends, so an accepted write
is never overwritten. Direct registers are served at once.

Recovery repair
---------------

When the safety manager starts a recovery it requests a repair, which starts
between two scrub steps. In the first cycle of the repair every shadow word
whose decoder shows a double-bit error takes its reserve word. Then a repair
walk visits every slot as the scrubber does, so a reserve word with a
double-bit error is rewritten from the backup and the shadow word from it. At
the same time the active tables are rewritten from the table backups by an
apply pass, shading and gamma in parallel, without the staging fallback,
unless the backups hold a staged set or part of a cancelled one (see `Staged
set`_). ``table_ready`` is low during the pass. The repair ends when both are
done, at most 435 cycles after it starts without host accesses to the
configuration registers (430 measured). It starts after the commit pass that
was running when it was requested (see `Where requests meet`_). Host
accesses slow the repair walk as they slow the scrubber, to three cycles a
slot under back-to-back writes, and the repair then takes up to 645 cycles
(642 measured). The table pass takes about 276 cycles and ends inside the
repair walk, which takes 424 cycles without traffic. If a backup word has a
double-bit
error during this pass (a second fault), ``ECC_BACKUP`` is raised and
``table_ready`` of that table stays low, so no frame uses the table until
reset.

Fault injection
---------------

``INJ_CTRL`` is held in the register block, and the block routes an armed
request by its kind and target. The targets are listed in the interface
specification's "Fault injection" table.

=============  ===========  ===================================================
kind           target       handled by
=============  ===========  ===================================================
0, 1 (flip)    0 to 2       the register block, on the next APB write of a
                            working register, a shading staging word or a
                            gamma staging word
0, 1 (flip)    above 2      the pixel units and the DMA, through ``inj``
2, 3           any          the safety manager, through ``klt_ctl_if``
=============  ===========  ===================================================

For a flip above target 2, ``inj.arm`` is high while ``ARM`` is set, with
``double_flip`` set for kind 1 and ``target`` and ``bit_index`` taken from
``TARGET`` and ``BIT``. ``ARM`` is cleared at the clock edge that ends the
cycle in which ``inj_done`` is high, so ``inj.arm`` is low in the next cycle.
``inj.arm`` is also held low in the cycle after the completing cycle of every
``INJ_CTRL`` write. A
unit keeps a spent flag from its flip until ``inj.arm`` falls, and the gap
clears that flag, so a request written while the previous one is still armed
or being applied is applied to the next write of its target. An ``INJ_CTRL``
write whose completing cycle is that of an ``inj_done`` is stored, and
``ARM`` then takes the written value.
An ``inj_done`` pulse clears ``ARM`` only while the register block drives
``inj.arm``, and a kind 2 or 3 request is cleared only by the safety
manager's acknowledge. A target that no unit holds is never acknowledged, so
``ARM`` stays set until you rewrite ``INJ_CTRL``. ``BIT`` selects the first
flipped codeword bit of the targets 0 to 2, and a double flip also flips the
next bit.

A write that arms a flip (``KIND`` 0 or 1) of a listed target whose last
flipped bit lies at or above the codeword width of that target ends in
PSLVERR and changes nothing. The widths come from the package constants of
the stores (``REG_CODE_W``, ``SHD_CODE_W``, ``GAM_CODE_W`` and the widths
built from ``RAW_W``, ``EXP_W``, ``LIN_W``, ``PIX_W``, ``CD_P1_PIX_W``,
``CD_P2_PIX_W``, ``CHROMA_SUM_W``, ``AXI_DATA_W``, ``STATS_SUM_W``,
``STORE_DATA_W``, ``TONE_WORD_W``, ``YUV_W`` and ``TNR_MOTION_W``), through
``inj_code_width`` in ``klt_regs_pkg``. The four tone targets (26 to 29)
share ``TONE_CODE_W``, 64 bits. For a target above 2 the register block only
checks ``BIT`` against these widths and passes the request on, and the unit
that holds the store applies the flip. The flip mask of the targets 0 to 2 is
decoded bit by bit, so no bit wraps around.

The DMA queues, the DMA burst ledger, the histogram bank and the noise
filter stores are held in units that keep their entry layouts to
themselves, so ``klt_regs_pkg`` names their widths on its own. You must
change these constants together with the entries.

======  ========================  ============================================
target  constant, bits            built as
======  ========================  ============================================
15, 16  ``DMA_BURST_CODE_W``, 49  word address (``DMA_WORD_ADDR_W``), beat
                                  count less one (4 bits), frame slot (1 bit)
                                  and ``RAM_CHECK_W`` check bits
17      ``DMA_W_ORDER_CODE_W``,   8 entry bits and ``RAM_CHECK_W``
        16
18      ``DMA_B_ORDER_CODE_W``,   3 entry bits and ``RAM_CHECK_W``
        11
19      ``HIST_CODE_W``, 34       a ``STATS_SUM_W`` count and 2 parity bits
20      ``DMA_LEDGER_CODE_W``,    12 entry bits and ``RAM_CHECK_W``
        20
21      ``HIST_RAM_CODE_W``, 72   two ``STATS_SUM_W`` counts and
                                  ``RAM_CHECK_W``
30      ``TNR_ROWS_CODE_W``, 48   four ``YUV_W`` samples (two current and two
                                  reference lumas) and ``RAM_CHECK_W``
31      ``TNR_CHROMA_CODE_W``,    four ``YUV_W`` samples (Cb, Cr and their
        62                        references), a ``TNR_MOTION_W`` motion and
                                  ``RAM_CHECK_W``
32, 33  ``TNR_FIFO_CODE_W``, 72   half a reference beat (``AXI_DATA_W`` / 2)
                                  and ``RAM_CHECK_W``, the low codeword of
                                  an entry, which takes the flip
======  ========================  ============================================

A write that arms a counter upset (``KIND`` 2) also ends in PSLVERR and
changes nothing when ``BIT`` is at or past the width of the counter copy that
``TARGET`` selects: 32 bits for the frame copies (``TARGET`` 0 and 1) and
``HEIGHT_W`` (12) bits for the line copies (``TARGET`` 2 and 3) and for the
copies of the exposure line counters (``TARGET`` 4 to 9), through
``inj_counter_width``. A counter upset of another target and a forced timeout
(``KIND`` 3) take any ``BIT``. Both range checks act on ``pwdata`` in the
cycle in which the write acts, in parallel, so the counter check adds no
logic to the path through the flip range check.

Modules
-------

================  =============================================================
module            content
================  =============================================================
klt_regs          commit control, the hardware pass, repair and restore
                  requests, fault reports and the decoding of the shadow set
                  into ``cfg_out``
klt_regs_apb      APB decode and access checks, read data, the direct
                  registers, ``CTRL`` requests and the injection routing
klt_regs_file     the working and backup RAMs, the reserve and shadow flops,
                  the hardware pass of the RAMs, the commit passes, the
                  restore and repair walks and the register scrubber
klt_regs_table    the staging and backup banks of one table, their passes over
                  the active copy and the table scrubber
klt_regs_pkg      register map: slot offsets, masks, reset values, the lock
                  and the codeword widths of the injection targets
================  =============================================================

Ports
-----

=========  ====================================  ================================
port       type                                  function
=========  ====================================  ================================
p*         APB4 slave (flat)                     host access, see the interface
                                                 specification; ``prdata``,
                                                 ``pready`` and ``pslverr``
                                                 registered
cfg_out    cfg_t                                 decoded shadow set, registered
shd_tbl    klt_tbl_if.master, 8 lanes, 30 bits   shading active tables
gam_tbl    klt_tbl_if.master, 2 lanes, 24 bits   gamma active table
ctl        klt_ctl_if.regs                       to and from the safety manager
fault      klt_fault_if.src                      ECC_CONFIG, ECC_STAGING,
                                                 ECC_BACKUP and corrected count
inj        inj_req_t                             injection request to the units
inj_done   logic                                 OR of the units' acknowledges
=========  ====================================  ================================

``klt_ctl_if`` carries, from the register block, the accepted ``START``,
``STOP`` and ``TEST`` (pulses on ``start``, ``stop`` and ``test_request``),
``hold`` (a commit pending or any pass that must finish before a grant),
``safety_cfg`` (the committed safety fields), ``init_busy``,
``commit_done``, ``commit_failed``, ``repair_done``, ``wdg_service``, the W1C
clears of ``IRQ_STATUS`` and ``FAULT_STATUS``, ``IRQ_ENABLE`` and the
injection requests of kinds 2 and 3. From the safety manager it carries
``commit_allow``, ``grant``, ``repair``, the injection acknowledge and the
values of the status registers that the safety manager keeps (``STATUS`` run
and test bits, ``FRAME_COUNT``, ``CORR_COUNT``, ``IRQ_STATUS``,
``FAULT_STATUS`` and ``TEST_DROPPED``).

Every output of the register block is driven from flops. The corrected
count of ``fault`` is the saturated sum of four registered counts, those of
the register sets, of the shading staging and backup banks and of the gamma
banks. The pulses on
``start``, ``stop``, ``test_request`` and ``wdg_service`` and the W1C clears
are high in the completing cycle of their write. ``irq_enable`` and the
injection requests change in the cycle after it. ``hold`` rises in the cycle
after the completing cycle of a ``COMMIT`` write, together with
``STATUS.BUSY``.

Verification
------------

The unit testbench ``dv/unit/regs/tb_regs.sv`` drives the APB port and a
model of the sequencer and of both table units. It checks:

* every PSLVERR case of the interface specification, including ``TEST``
  before a commit and a write to ``TEST_DROPPED``, and a clean access in the
  first cycle after reset;
* the reset values of ``TEST_FRAME`` and the three ``EXPECT`` registers, the
  mask of ``TEST_FRAME``, the ``STATUS`` test bits and ``TEST_DROPPED``;
* the reset value and the mask of each of the 14 HDR registers, their reset
  view on ``cfg_out``, and PSLVERR on the first offset past them (0x838);
* the reset value and the mask of each of the 51 tone registers, their reset
  view on ``cfg_out`` with the reset compression curve, and PSLVERR on the
  first offset past them (0x9CC);
* random values in every tone register through a commit and a grant, and
  six commits that put ``STRENGTH``, ``ALPHA`` and both zone counts at 0, at
  their limits and one above, up to the largest field value, against the
  clamps and ``test_pair`` above;
* the reset value and the mask of each of the 19 noise filter registers, the
  four second-set base registers and ``DMA_CTRL``, their reset view on
  ``cfg_out`` (every weight 256), and PSLVERR at the unmapped neighbours
  0x63C, 0x650, 0x9FC and 0xA4C;
* three commits of random values in every noise filter and second-set base
  register and in ``DMA_CTRL``, with ``ENABLE``, ``CHROMA`` and
  ``ALTERNATE`` in both states and weights from 254 to 258 and at 511, each
  field of ``cfg_out.tnr``, ``y_base2``, ``uv_base2`` and ``alternate``
  unchanged until the grant and then as written;
* PSLVERR on a write to each of these 24 registers while a commit is
  pending, with the read-back unchanged, and each of them still writable
  after the locking commit;
* the wait states of direct, configuration and table accesses, reads and
  writes, and the wait during the hardware pass;
* a configuration write in the first cycle of the hardware pass, which waits
  for the register RAMs and persists, and a direct read served during the
  pass;
* that no output changes between clock edges while the testbench changes the
  inputs there;
* that a table write issued in the first cycles after reset to a word that the
  hardware pass fills late (gamma word 511) waits and then persists;
* the reset contents of both active tables;
* a commit written while a frame is in flight (``commit_allow`` low), with
  one register, a gamma word or a shading word changed and with
  back-to-back reads through its apply pass in each of the four phases: the
  stage pass ends without ``commit_allow``, ``cfg_out``, the reserve and the
  active tables stay unchanged until it rises, and the apply pass ends within
  300 cycles of it;
* a commit and the shadow load at the grant, with ``cfg_out`` unchanged until
  the grant, including the test pattern, the expected CRCs, random values
  in every HDR register and the reset compression curve in ``cfg_out.tone``;
* a commit and a grant of each ``EXPOSURES`` value from 0 to 3: the read-back
  is the written field, and the exposure counts and ``linear_input`` on
  ``cfg_out`` take 1, 1, 2 and 3 and 0, 0, 1 and 1 at the grant;
* ``TEST`` after a commit reaching the safety manager, and ``TEST`` with
  ``STOP`` not reaching it;
* a commit with a double-bit error injected into a working register and into
  a table staging word: cancelled, the old set in force and read back from the
  active tables, and the table backups restored by the restore pass that
  follows;
* a backup word upset between the end of a commit and the grant, and a second
  commit cancelled before the grant: the shadow takes exactly the first
  committed set;
* a register backup word and a gamma backup word upset during the apply pass:
  the commit takes the staging words, and the gamma backup is restored from
  the active copy afterwards;
* writes while ``BUSY`` end in PSLVERR;
* lock: PSLVERR after the locking commit (also on the ``EXPECT`` and
  ``EXPECT_*2`` registers and ``HDR_CTRL``, while ``HDR_SAT`` and
  ``TONE_CTRL`` stay writable), a double-bit error in
  the locked working words of ``FRAME_SIZE`` and ``HDR_CTRL`` repaired without
  reset and not reported again, and a commit that meets such an error in its
  stage pass;
* a double flip armed through ``INJ_CTRL`` on the next working write, which
  cancels the next commit;
* an ``INJ_CTRL`` write in the access cycle of a unit's ``inj_done``: the
  write is stored, ``inj.arm`` is low for one cycle, and a model unit with its
  spent flag applies the new request exactly once at its next write;
* ``inj.arm`` low in the cycle after every ``INJ_CTRL`` write, also a rewrite
  of an armed request;
* ``INJ_CTRL`` with ``BIT`` at the last accepted value and one past it for
  every listed target, single and double, and the flips at the last bit of a
  working word landing on exactly those bits;
* for the targets 15 to 33, single and double, the last accepted ``BIT``
  accepted and every value above it up to 255 refused with ``INJ_CTRL``
  unchanged and no request to a unit;
* for the noise filter targets 30 to 33, single and double, the last
  accepted ``BIT`` (47, 61, 71 and 71 for a single flip) reaching the units
  on ``inj`` with its target, bit and kind, and one past it refused;
* for a counter upset of each of the ten counter copies, the highest ``BIT``
  accepted and passed to the safety manager, and every value from the width
  of the copy to 255 refused with ``INJ_CTRL`` unchanged; a counter upset of
  an unlisted target, a forced timeout and a disarmed write with any ``BIT``
  accepted;
* a single-bit error in a table staging word read by the stage pass and in a
  table backup word read by the apply pass, counted once by the scrubber;
* the longest lap of every scrubber without host traffic and under
  back-to-back writes to its own store, and the cycles from the completing
  cycle of an APB write that stores a flipped word to the report of the
  flip, single and double, against the figures of the interface
  specification;
* a host write in the cycle in which the scrubber reads the same working word,
  in its decode step and in its write-back step: the write is stored and no
  correction is counted;
* host writes and reads in the cycle in which the stage pass reads a word, a
  host read against a stage pass write-back (the pass reads its next slot
  again, and the correction is counted once), reads in every fifth cycle
  through the stage pass, and back-to-back reads through the stage pass in
  each of the four phases against it, each commit within the bound;
* double-bit errors in a working word and in a backup word during the stage
  pass, the apply pass, the restore walk and the scrub;
* injection requests to the units: the fields of ``inj`` for a single and a
  double flip, ``ARM`` cleared in the cycle after ``inj_done``, ``ARM`` kept
  for a target that no unit holds and for a counter upset that sees a unit's
  ``inj_done``, and no ``inj`` request for kinds 2 and 3 or for targets 0 to 2;
* reset in the middle of a commit, followed by an access;
* scrub repair of single-bit and double-bit errors in every set;
* the recovery repair of a shadow word and of the active tables against the
  435-cycle bound, and a repair under back-to-back configuration writes
  against the 645-cycle bound;
* the commit time against the 600-cycle bound;
* random register and gamma traffic with commits and grants against a model
  of the working, committed and shadow sets (``+random=N``).

The list of the register block runs these tests:

===================  ==========================================================
test                 content
===================  ==========================================================
regs_directed        every directed check above except the suites below
regs_random          the directed checks and 400 random steps
regs_rand_init       the directed checks and 200 random steps, from a random
                     state of every flop and RAM model
regs_inj_range       the ``INJ_CTRL`` ranges of the targets 15 to 33 and of
                     the counter upsets (``+suite=inj_range``)
regs_scrub_laps      the scrub laps and the latency of a flipped word
                     (``+suite=scrub_laps``)
regs_scrub_bound     a search over every placement of host accesses in a cycle
                     model of the three scrubbers, whose worst cases must equal
                     the figures of the interface specification
regs_table_count     a single-bit error in a table staging word before a commit
                     and in a table backup word during its apply pass, for both
                     tables, counted exactly once (``+suite=table_count``)
regs_shadow_window   a double-bit error in the ``WDG_OPEN`` shadow word between
                     the end of a commit and the next grant, repaired once by
                     the scrubber and once by a recovery repair: ``WDG_OPEN``
                     takes the new set while every other field of ``cfg_out``
                     keeps the old one, ``ECC_CONFIG`` is reported while the
                     word holds the error, and the grant brings the whole new
                     set; then a single-bit error in the same word, corrected
                     in place and counted once (``+suite=shadow_window``)
regs_requests_meet   requests that meet in one cycle
                     (``+suite=requests_meet``): a grant in the write-back
                     step of a scrub that found a single-bit and a double-bit
                     error in the CCM shadow word, after which the shadow
                     holds the new set in full; a recovery repair requested
                     in the stage pass of a commit, which runs before its
                     apply pass and rewrites the upset ``WDG_OPEN`` shadow
                     word with the old committed value, and one requested in
                     the apply pass, which starts after the commit ends and
                     rewrites it with the new one; ``COMMIT`` written during
                     a repair, which sets
                     ``BUSY`` and starts its stage pass after the repair
                     ends; an ``INJ_CTRL`` write completing in the cycle of
                     the safety manager's acknowledge of a counter upset,
                     which is stored and stays armed until its own
                     acknowledge
regs_hdr             the HDR registers alone (``+suite=hdr``): reset values
                     and masks, random values through a commit and a grant,
                     every ``EXPOSURES`` value, ``HDR_CTRL`` written with
                     ``LOCK`` and refused after the locking commit, and a
                     double-bit error in its locked working word, reported
                     once and repaired from the reserve
regs_tnr             the noise filter registers, the second-set bases and
                     ``DMA_CTRL.ALTERNATE`` alone (``+suite=tnr``): reset
                     values, masks and unmapped neighbours, three commits of
                     random values, PSLVERR while a commit is pending, the
                     ``INJ_CTRL`` range of the targets 30 to 33 and the
                     registers still writable after the lock
===================  ==========================================================

Every test runs with the register block checker bound. The last run of
``regs_scrub_laps`` printed the figures below, in cycles.

==========  ========  ==========  ===================  =====================
scrubber    lap, no   lap, back-  flip found, no       flip found, back-to-
            traffic   to-back     traffic (bound)      back writes (bound)
                      writes
==========  ========  ==========  ===================  =====================
register    424       636         425 (425)            634 (637)
shading     273       819         274 (274)            818 (818)
gamma       256       768         257 (257)            767 (767)
==========  ========  ==========  ===================  =====================

Each flip figure is the worst of three single and three double flips, each
written just after the scrubber passed the word. The bounds come from
``regs_scrub_bound``. The testbench does not reach the register bound of 637
cycles, because the ``INJ_CTRL`` write before the flip leaves the working RAM
free for three cycles.

The formal harness ``formal/regs_atomic.sby`` proves, for a register file of
four words with its working and backup RAMs and by k-induction at depth 4,
that the shadow set changes only at a grant or a recovery repair, that a
grant loads the whole reserve, and that only an apply pass writes the
reserve, with grants allowed during a stage pass and a restore walk. With the
register block's rules that a grant never meets an apply pass or a repair and
that a pass starts only between scrub steps, the pipeline therefore sees
either the whole old or the whole new set within a frame. The proof assumes
that no word is upset,
because the SECDED proofs cover the codes. ``klt_regs_chk`` checks the same
properties as concurrent SVA in every simulation, with upsets allowed where
they are reported.
