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
the map does not list are stored as 0. There are 124 configuration words,
numbered in address order from ``FRAME_SIZE`` (slot 0) to ``LOCK`` (slot
123). ``EXPECT_Y``, ``EXPECT_UV`` and ``EXPECT_STATS`` are slots 114 to 116,
and ``WDG_CTRL`` is slot 117. Each slot exists four times:

=========  ===================================================================
set        content
=========  ===================================================================
working    written by the host, read back by the host, the source of a commit
backup     the latest committed set, written by the stage pass of a commit
reserve    a second copy of the latest committed set, written by the apply
           pass of a commit after every staging word has passed its check
shadow     the set in force, decoded continuously into ``cfg_out``
=========  ===================================================================

Outside a commit the backup and the reserve hold the same content. The shadow
equals them too, except between the end of a commit and the next grant, when
it still holds the previous set. All four sets take their encoded reset
values in reset.

The tables have a staging copy and a backup copy in ``klt_ram_sp``, with 8
check bits on each word. The active copies live in the shading and colour
units and are written through ``klt_tbl_if``.

=========  =====  =====  ========  =============================================
table      banks  words  data      host word ``w`` maps to
=========  =====  =====  ========  =============================================
shading    8      273    30 bits   channel ``c``, word ``w`` of the channel:
                                   bank ``2c + (w >= 273)``, address ``w`` or
                                   ``w - 273``
gamma      8      64     24 bits   bank ``w mod 8``, address ``w / 8``
=========  =====  =====  ========  =============================================

The shading bank numbers equal the lanes of ``shd_tbl``. The shading banks
(10,374 bits each) use RAM macros and the gamma banks (2,048 bits each) use
flops, as the RAM wrapper decides.

A pass over the active copy counts transfers. Each transfer writes one word
into every lane, and the banks form groups of as many banks as there are
lanes (one group of eight for shading, eight groups of one for gamma). The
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

APB timing
----------

Register accesses complete in the first cycle of the access phase (``pready``
high with ``penable``). Table accesses complete in the third cycle of the
access phase for a read and in the second for a write, as the interface
specification states. Beyond that, a table access waits with ``pready`` low
while the block owns the table RAMs:

* during the hardware pass after reset (``STATUS.INIT_BUSY``);
* during a commit, for reads (writes end in PSLVERR at once);
* during the repair pass of a recovery and the restore pass of a table
  backup.

A write to ``CTRL`` with ``COMMIT`` or ``START`` set also waits while
``INIT_BUSY`` is set. The longest wait is one hardware pass or one commit
(see `Commit`_), about 800 cycles.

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
the current access, including an access that waits through reset. The word
itself is read in the access phase, so a read returns the working word as it
is in the cycle that completes the access. Write data and ``pstrb`` are taken
in the access phase. Note that a master that raises ``penable`` without a
setup phase, or changes ``paddr`` between the phases, breaks the protocol and
gets the decode of the previous address.

Write data is masked to the listed bits and encoded before it is stored. A
read of a configuration register returns the corrected working word. A read
of a word whose working copy has a double-bit error returns the stored data
bits and ``pslverr`` is not set. You find the error in
``FAULT_STATUS.ECC_STAGING`` once the scrubber has passed the word.

Commit
------

Writing ``CTRL.COMMIT`` sets ``STATUS.BUSY``. The commit waits until the
sequencer allows it (no frame in flight and every pixel unit idle, see
:doc:`safety`), and then runs two passes. Registers and both tables take
part in each pass at once.

=======  ====================================================================
pass     work
=======  ====================================================================
stage    Every working word is decoded and written, re-encoded, into the
         backup, one word a cycle (124 cycles). Every table staging word is
         decoded and written into the table backup, all eight banks of a
         table in parallel (273 cycles for shading, 64 for gamma).
apply    Started only when the stage pass found no double-bit error in
         staging. Every backup word is decoded and written into the reserve,
         one a cycle. The table backups are decoded and written into the
         active copies through ``klt_tbl_if``: shading as 273 transfers of 8
         lanes, gamma as 512 transfers of one lane in ascending word order.
=======  ====================================================================

A commit therefore ends at most 800 cycles after it starts (about 276 cycles
of stage pass and 516 of apply pass, set by the single gamma lane), as long
as the units keep ``ready`` high on their table ports while idle. The
register walk of 124 cycles ends well inside both table passes, so the number
of configuration registers does not set the commit time. The unit testbench
measures 792 cycles from the ``COMMIT`` write to ``commit_done``, for a clean
commit and for a cancelled one. The gamma apply pass cannot start earlier,
because a staging error found late in the stage pass must still leave the
whole old gamma table in force. At the end
of the commit ``STATUS.COMMITTED`` is set, ``STATUS.COMMIT_FAILED`` is
cleared, the sequencer gets ``commit_done`` and the shadow set is marked for
loading at the next grant. At that grant all 124 shadow words take the reserve
in one cycle. The safety manager also pulses ``ctl.grant`` at a test start, so
a test frame is generated with the committed set. No commit can complete
before the test frame's own grant, and that second pulse finds no new set and
loads nothing.
Tables need no step at the grant, because their active copies were written
while the pipeline was idle and no frame can start before the grant.

A double-bit error in a staging word during the stage pass cancels the
commit. The pass runs to its end, and then:

* the backup registers take the reserve in one cycle, so they hold the latest
  committed set again;
* the table backups are restored from the active copies, read through
  ``klt_tbl_if`` (273 and 512 transfers in parallel);
* ``STATUS.COMMIT_FAILED`` is set and ``commit_failed`` is pulsed; the
  ``ECC_STAGING`` fault was raised when the word was read.

A cancelled commit ends at most 800 cycles after it starts. The shadow, the
reserve and the active tables are never written by a cancelled commit, so the
pipeline keeps the whole previous set.

A locked working word (see `Lock`_) with a double-bit error does not cancel
the commit. The stage pass takes the reserve word instead, writes it back
into the working word and raises ``ECC_STAGING``.

If a backup word shows a double-bit error during the apply pass (an upset
after the stage pass wrote it), the apply pass uses the staging word at the
same slot instead. Staging cannot change while ``BUSY`` is set, so this is
the same content. ``ECC_BACKUP`` is raised. The apply pass rewrites a register
backup word at once. A table backup word is found later by the scrubber and
restored from the active copy.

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

The register scrubber visits one slot a cycle, 0 to 123 in turn, and decodes
the working, backup, reserve and shadow word of that slot. The slot is held
both as a number and as a one-hot vector, which selects the four words without
a compare. It pauses during a commit. The table scrubber reads one address of
every staging and backup bank of both tables, and in the next cycle writes
back each word that had a single-bit error. It runs only in cycles in which
the table RAMs have no other user, and it drops a step in which the host
touched a table RAM.

================  =============================  ===============================
set               single-bit error               double-bit error
================  =============================  ===============================
working           written back corrected         ``ECC_STAGING``; a locked word
                                                 is rewritten from the reserve,
                                                 any other word stays until you
                                                 rewrite it
backup            written back corrected         ``ECC_BACKUP``; rewritten from
                                                 the reserve
reserve           written back corrected         ``ECC_BACKUP``; rewritten from
                                                 the backup
shadow            written back corrected         ``ECC_CONFIG`` (also from the
                                                 shadow decoder); rewritten
                                                 from the backup
table staging     written back corrected         ``ECC_STAGING``; stays until
                                                 you rewrite it
table backup      written back corrected         ``ECC_BACKUP``; the backup of
                                                 that table is restored from its
                                                 active copy by a restore pass
================  =============================  ===============================

A working word with a double-bit error that is not locked raises
``ECC_STAGING`` each time the scrubber passes it, so the fault pair stays at
fault until you rewrite the word or clear the bit from ``PAIR_MASK``.

A restore pass is taken like a commit: it waits until the sequencer allows it
and holds the next grant until it ends (at most 520 cycles). A word that the
unit reads back with ``rerror`` set cannot be restored. It is written into the
backup with two check bits inverted, so it stays detectable, and
``ECC_CONFIG`` is raised.

Every corrected single-bit error is counted once, when it is written back or
passed on corrected by a commit pass, on the ``corrected`` output of
``fault``.

Where requests meet
-------------------

This adds to the table in the interface specification.

=====================================  ========================================
requests on one word or resource       outcome
=====================================  ========================================
APB write and scrub write on one       the APB write is stored and the scrub
working word                           write is dropped
Grant shadow load and scrub write on   the grant load is stored
one shadow word
Recovery repair and scrub write on     the repair is stored (same content)
one shadow word
APB table access and table scrubber    the APB access takes the RAM; the
                                       scrub step is dropped and repeated
APB table access and a table pass      the access waits; writes during
                                       ``BUSY`` end in PSLVERR at once
Recovery repair requested during a     the repair starts after the commit
commit                                 ends
Commit pending during a repair         the commit starts after the repair
=====================================  ========================================

Hardware pass after reset
-------------------------

After reset every staging and backup word of both tables is written with the
reset contents (shading gain 0x1000, gamma entry *i* equal to 4 *i*, with
check bits), 273 cycles for shading and 64 for gamma. Then the active copies
are written from the backups by an apply pass. ``STATUS.INIT_BUSY`` is set and
``table_ready`` is low on both table ports until the pass ends, about 800
cycles after reset. Table accesses and ``CTRL`` writes that set ``COMMIT`` or
``START`` wait until then, so an accepted write is never overwritten. Register
accesses are served at once.

Recovery repair
---------------

When the safety manager starts a recovery it requests a repair. In the first
cycle of the repair every shadow word whose decoder shows a double-bit error
takes its backup word. Then the active tables are rewritten from the table
backups by an apply pass, shading and gamma in parallel, without the staging
fallback. ``table_ready`` is low during the pass. The repair ends at most 520
cycles after it starts, or after the end of a commit that was running when it
was requested. If a backup word has a double-bit error during this pass (a
second fault), ``ECC_BACKUP`` is raised and ``table_ready`` of that table stays
low, so no frame uses the table until reset.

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
``inj.arm`` is also held low in the cycle after every ``INJ_CTRL`` write. A
unit keeps a spent flag from its flip until ``inj.arm`` falls, and the gap
clears that flag, so a request written while the previous one is still armed
or being applied is applied to the next write of its target. An ``INJ_CTRL``
write in the cycle of an ``inj_done`` is stored, and ``ARM`` then takes the
written value.
An ``inj_done`` pulse clears ``ARM`` only while the register block drives
``inj.arm``, and a kind 2 or 3 request is cleared only by the safety
manager's acknowledge. A target that no unit holds is never acknowledged, so
``ARM`` stays set until you rewrite ``INJ_CTRL``. ``BIT`` selects the first
flipped codeword bit of the targets 0 to 2, and a double flip also flips the
next bit.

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
klt_regs_file     the four sets of configuration words, their passes and the
                  register scrubber
klt_regs_table    the staging and backup banks of one table, their passes over
                  the active copy and the table scrubber
klt_regs_pkg      register map: slot offsets, masks, reset values and the lock
================  =============================================================

Ports
-----

=========  ====================================  ================================
port       type                                  function
=========  ====================================  ================================
p*         APB4 slave (flat)                     host access, see the interface
                                                 specification
cfg_out    cfg_t                                 decoded shadow set, registered
shd_tbl    klt_tbl_if.master, 8 lanes, 30 bits   shading active tables
gam_tbl    klt_tbl_if.master, 1 lane, 24 bits    gamma active table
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

Verification
------------

The unit testbench ``dv/unit/regs/tb_regs.sv`` drives the APB port and a
model of the sequencer and of both table units. It checks:

* every PSLVERR case of the interface specification, including ``TEST``
  before a commit and a write to ``TEST_DROPPED``, and a clean access in the
  first cycle after reset;
* the reset values of ``TEST_FRAME`` and the three ``EXPECT`` registers, the
  mask of ``TEST_FRAME``, the ``STATUS`` test bits and ``TEST_DROPPED``;
* the wait states of register and table accesses, and the wait during the
  hardware pass;
* that a table write issued in the first cycles after reset to a word that the
  hardware pass fills late (gamma word 511) waits and then persists;
* the reset contents of both active tables;
* a commit and the shadow load at the grant, with ``cfg_out`` unchanged until
  the grant, including the test pattern and the expected CRCs;
* ``TEST`` after a commit reaching the safety manager, and ``TEST`` with
  ``STOP`` not reaching it;
* a commit with a double-bit error injected into a working register and into
  a table staging word: cancelled, the old set in force and read back from the
  active tables;
* a backup word upset between the end of a commit and the grant, and a second
  commit cancelled before the grant: the shadow takes exactly the first
  committed set;
* a register backup word and a gamma backup word upset during the apply pass:
  the commit takes the staging words, and the gamma backup is restored from
  the active copy afterwards;
* writes while ``BUSY`` end in PSLVERR;
* lock: PSLVERR after the locking commit (also on the ``EXPECT`` registers),
  a double-bit error in a locked
  working word repaired without reset and not reported again, and a commit
  that meets such an error in its stage pass;
* a double flip armed through ``INJ_CTRL`` on the next working write, which
  cancels the next commit;
* an ``INJ_CTRL`` write in the access cycle of a unit's ``inj_done``: the
  write is stored, ``inj.arm`` is low for one cycle, and a model unit with its
  spent flag applies the new request exactly once at its next write;
* ``inj.arm`` low in the cycle after every ``INJ_CTRL`` write, also a rewrite
  of an armed request;
* injection requests to the units: the fields of ``inj`` for a single and a
  double flip, ``ARM`` cleared in the cycle after ``inj_done``, ``ARM`` kept
  for a target that no unit holds and for a counter upset that sees a unit's
  ``inj_done``, and no ``inj`` request for kinds 2 and 3 or for targets 0 to 2;
* reset in the middle of a commit, followed by an access;
* scrub repair of single-bit and double-bit errors in every set;
* the recovery repair of a shadow word and of the active tables;
* the commit time against the 800-cycle bound;
* random register and gamma traffic with commits and grants against a model
  of the working, committed and shadow sets (``+random=N``).

Every test runs with the register block checker bound. One run starts from a
random state of every flop and RAM model.

The formal harness ``formal/regs_atomic.sby`` proves, for a register file of
four words and by k-induction at depth 4, that the shadow set changes only at
a grant or a recovery repair, that a grant loads the whole reserve, and that
only an apply pass writes the reserve. With the register block's rule that a
grant never meets a pass, the pipeline therefore sees either the whole old or
the whole new set within a frame. The proof assumes that no word is upset,
because the SECDED proofs cover the codes. ``klt_regs_chk`` checks the same
properties as concurrent SVA in every simulation, with upsets allowed where
they are reported.
