.. ============================================================================
.. interface.rst : ports, registers and behaviour of wb_gnss_top
.. ============================================================================

======================================
Whitebeam-GNSS Interface Specification
======================================

1. Design
=========

Whitebeam-GNSS is a GPS and Galileo tracking baseband built around one
time-multiplexed correlator engine. Two-bit IF samples of up to two bands
enter on the ADC clock, are packed eight to a block, cross into the core clock
through one asynchronous FIFO per band and are written into a ring of 512
blocks per band. The engine visits one channel at a time. For a visit the
channel's state rows are read from SRAM banks, up to 64 consecutive blocks of
the channel's band are processed at one block per cycle, and the final state
is written back. Dump records of every channel go to double-buffered result
RAMs that the host reads through an AHB-Lite slave.

The block is delivered in two builds of one top level.

.. table:: Builds

   ========== ======== ==== ================= ============== ===============
   Build      Channels Arms Bands             Code RAM slots File list
   ========== ======== ==== ================= ============== ===============
   large      64       6    L1/E1 and L5/E5a  36             rtl/large.f
   large-32   32       6    L1/E1 and L5/E5a  36             rtl/large32.f
   small      16       3    L1/E1             16             rtl/small.f
   ========== ======== ==== ================= ============== ===============

The large-32 build exists for the area check and is otherwise identical to
the large build. The arms of the large build are very early (VE), early (E),
prompt (P), late (L), very late (VL) and data prompt (DP). The small build has
E, P and L.

The loop assist, the measurement unit and the acquisition unit are not
part of this release. Their register regions are reserved (an access gets an
ERROR response), ``irq_meas`` and ``irq_acq`` are driven low, and the rules
that they will follow are given in section 12 so that the rest of the block
does not change when they are added.

2. Ports
========

The port list is the same in every build. The small build ignores
``adc_l5``.

.. table:: Top-level ports of wb_gnss_top

   ============ ===== ===== ======== =============================================
   Port         Dir   Width Clock    Description
   ============ ===== ===== ======== =============================================
   clk          in    1     --       core clock, 600 MHz, also HCLK
   rst_n        in    1     clk      core reset, synchronous, active low, HRESETn
   adc_clk      in    1     --       sample clock, 45 MHz, at most half of clk
   adc_rst_n    in    1     adc_clk  ADC-side reset, synchronous, active low
   adc_l1       in    2     adc_clk  L1/E1 sample code
   adc_l5       in    2     adc_clk  L5/E5a sample code
   HSEL         in    1     clk      AHB-Lite slave select
   HADDR        in    32    clk      byte address; bits 17:0 are decoded
   HTRANS       in    2     clk      transfer type
   HWRITE       in    1     clk      write
   HSIZE        in    3     clk      transfer size; only 3'b010 is supported
   HBURST       in    3     clk      burst type; bursts are taken beat by beat
   HPROT        in    4     clk      protection; ignored
   HWDATA       in    32    clk      write data
   HREADY       in    1     clk      bus ready
   HREADYOUT    out   1     clk      slave ready
   HRESP        out   1     clk      slave response, 1 = ERROR
   HRDATA       out   32    clk      read data
   irq_result   out   1     clk      level, a dump record became visible
   irq_meas     out   1     clk      level, driven low in this release
   irq_acq      out   1     clk      level, driven low in this release
   irq_error    out   1     clk      level, band error or channel overrun
   ============ ===== ===== ======== =============================================

Every input is sampled on the rising edge of its clock. The ring margin of
section 4.3 covers the time from a channel's selection to the last block of
its visit only while ``adc_clk`` runs at no more than half the ``clk``
frequency, so a faster ``adc_clk`` is outside the specification. The interrupt
outputs and every AHB output come from flip-flops.

3. Clocks and resets
====================

3.1 Domains
-----------

The core domain contains everything except the ADC side of the ingest, which
runs on ``adc_clk`` and holds only the input registers, the packer and the
write side of the two FIFOs. Control registers live in the core domain. The
only signal that crosses into the ADC domain is the synchronized ``run`` bit.

3.2 Reset of the core domain alone
----------------------------------

While ``rst_n`` is low the AHB slave accepts no transfer. ``HREADYOUT`` is
high, ``HRESP`` is OKAY and ``HRDATA`` is zero, and a transfer addressed to the
slave in this time is ignored. Every register returns to its reset value,
every channel becomes inactive, the block counter returns to zero and
``CTRL.RUN`` clears. The reset is carried into the ADC domain through a reset
synchronizer, so both sides of both FIFOs are held in reset until both domains
are out of reset and the FIFO read side shows empty meanwhile. No word written
before the reset is ever popped after it. The SRAM contents are not cleared,
so the host must write every row of a channel before enabling it. The first
transfer in the first cycle after ``rst_n`` rises is accepted normally.

Both ``rst_n`` and ``adc_rst_n`` must be asserted at power-on.

3.3 Reset of the ADC domain alone
---------------------------------

While ``adc_rst_n`` is low no sample is captured. Both FIFOs are held in reset
through the handshake, their read side shows empty, and the core keeps
running: channels keep their state and may still process blocks that are
already in the ring. When ``adc_rst_n`` rises, capture resumes at a block
boundary if ``CTRL.RUN`` is set. The missing samples form a sample gap. The
block counter does not advance over a gap, both bands flag it
(``BAND_STATUS``), and ``IRQ_STATUS.ERROR`` is set. The two bands remain
aligned, because they share the reset, the packer and the pop. The gap is
flagged once per ADC reset, and only if at least one block was popped since
the last core reset while ``RUN`` was set.

.. table:: Reset of one domain alone, seen at each port

   ================= ====================================== ======================================
   Port              ``rst_n`` low alone                    ``adc_rst_n`` low alone
   ================= ====================================== ======================================
   AHB slave         no transfer accepted, ``HREADYOUT``    normal
                     high, ``HRESP`` OKAY
   interrupts        low                                    ``irq_error`` when unmasked, after
                                                            the gap is flagged
   ``adc_l1``,       ignored, capture restarts only after   ignored, capture restarts at a block
   ``adc_l5``        the host sets ``RUN`` again            boundary after the reset ends
   ================= ====================================== ======================================

4. Sample input
===============

4.1 ADC formats
---------------

Each band has its own format, selected in ``CTRL``. The two-bit code is
converted on the core side to the levels {+-1, +-3}.

.. table:: Code to level

   ==== =============== ============= ================
   Code Sign-magnitude  Offset binary Two's complement
   ==== =============== ============= ================
   00   +1              -3            +1
   01   +3              -1            +3
   10   -1              +1            -3
   11   -3              +3            -1
   ==== =============== ============= ================

4.2 Blocks and the block index
------------------------------

A register write takes effect at the ``clk`` edge that ends its data phase.
``CTRL.RUN`` passes a two-flop synchronizer into the ADC domain, and the
sample on the pins at the third rising edge of ``adc_clk`` after the write
takes effect is sample 0 of block 0. In silicon the synchronizer can add one
edge, so software never relies on this latency. Testbenches do. Eight
consecutive samples form a block. Capture stops at the next block boundary
after ``RUN`` clears, and a partial block is dropped. Both bands are packed
by one packer and written in the same ``adc_clk`` cycle, and the core pops
both FIFOs together, so block k holds the same ``adc_clk`` cycles in both
bands.

Blocks are numbered by a 32-bit block counter that starts at zero after a
core reset and counts every block popped from the FIFOs. It wraps modulo
2^32. Block indices are compared modulo 2^32: block a is ahead of block b when
(a - b) mod 2^32 lies in [1, 2^31). The absolute sample index of sample i of
block k is 8k + i.

4.3 Ring
--------

Each band keeps the last 512 blocks (4,096 samples) in a ring, of which
the 508 blocks behind the head are always readable. ``HEAD_L1``
and ``HEAD_L5`` hold the index of the next block to be written, which is the
same in both bands. A channel can be processed up to the head. A channel
whose lag, the number of blocks between its position and the head, reaches
496 blocks (the ring less a margin of 16 blocks) is halted with overrun
status.

4.4 Band errors
---------------

.. table:: Band error events

   ================ =============================== ==============================
   Event            Cause                           Effect
   ================ =============================== ==============================
   FIFO overflow    a word written while full       word dropped in both bands,
                                                    sticky bit, ``IRQ_STATUS.ERROR``
   Sample gap       ADC reset while the core runs   sticky bit, ``IRQ_STATUS.ERROR``
   ================ =============================== ==============================

The core pops a word in the cycle after it becomes visible, so an overflow
can only follow a core stall, and the core never stalls its pop. The overflow
bit is kept for completeness.

5. Channels
===========

5.1 Ownership
-------------

Each channel is in one of four ownership states, shown in its ``STATUS``
register.

.. table:: Ownership states

   ========= ===== ==================================================================
   State     Value Meaning
   ========= ===== ==================================================================
   INACTIVE  0     the host owns every row of the channel
   IDLE      1     the state rests in the banks
   INFLIGHT  2     a visit holds the state, the bank copy is stale
   APPLY     3     a dump visit's write-back, with any shadow apply, and then the
                   loop's rate write have not landed
   ========= ===== ==================================================================

A host write to the config, rate, dynamic, loop or secondary row of a channel
that is not INACTIVE gets an ERROR response and changes nothing. A host read of an
active channel's row returns the bank copy, which is not coherent with a visit
in flight. A shadow write while a commit is pending gets an ERROR response.

5.2 Enable
----------

The host writes every row of an inactive channel and then writes ENABLE to
the channel's ``CMD`` register. The block reads the rows and checks them. A
channel that passes becomes IDLE. A channel that fails stays INACTIVE with the
cause in ``STATUS.CAUSE``. The write completes with OKAY in both cases, after
the wait states needed to read the rows. An ENABLE to a channel that is not
INACTIVE, or that is still stopping, gets an ERROR response.

.. table:: Enable checks

   ============= ===== =============================================================
   Cause         Value Refused when
   ============= ===== =============================================================
   CODE_LEN      2     code length outside 64 to 16,383 chips
   SPACING       3     E/L spacing outside 1 to 16, or (large build) VE/VL spacing
                       outside 1 to 16 or below the E/L spacing
   INTEG_LEN     4     tracking integration length 0, or data stream enabled with
                       data integration length 0
   CODE_SLOT     5     a memory code, or the data memory code when the data stream
                       is enabled, does not fit in the slots from its first slot on
   START_BLK     6     start block more than 2,048 blocks ahead of the head, or
                       496 or more blocks behind it
   CODE_RATE     7     code rate word above 0x4000_0000
   BAND          8     band L5 in the small build
   SEC_LEN       9     secondary code enabled with length 0 or above 128
   ============= ===== =============================================================

When several checks fail, the cause reported is the first in the order of
the table. A rate or shadow row write that sets a code rate word above
0x4000_0000, or band L5 in a one-band build, gets an ERROR response, so the
CODE_RATE and BAND causes are seen only for rows left over from before a core
reset. The small build ignores ``data_en``, so it keeps ``data_cnt`` and
``data_seq`` unchanged.
The host must write ``epoch_next`` as zero unless ``code_chip`` is zero, and
``dline_epoch`` with marks at least one code period apart. A row that breaks
this rule can put two prompt epochs into one block, and the engine then
counts only the later one.

The start block is the dynamic row's ``blk_pos``. It is compared at full
width with the head of the channel's band at the time of the enable. A start
block ahead of the head is legal: the channel is IDLE but not eligible, and
``STATUS.WAITING`` is set, until the head passes the start block. A start
block behind the head is processed from the ring.

5.3 Visits
----------

An IDLE channel is eligible when its band's head is at least ``THRESHOLD``
blocks ahead of its position (``THRESHOLD`` is 1 to 64, reset value 32). Of
the eligible channels the one with the oldest position is visited first, and
ties go to the lowest channel index. A visit processes consecutive blocks from
the channel's position and ends at the first of these:

* 64 blocks,
* the head as seen when the visit was selected,
* the block that holds a tracking dump, which is included,
* a disable request, checked before every block.

Results never depend on the order or length of visits. The selection tree
has L pipeline stages (1 at 4 channels, 2 at 16 and 3 at 32 or 64), and the
oldest eligible channel is selected within L + 1 cycles in which the visit
pipeline can take a context. A channel is therefore visited once every
eligible channel with an older position has had its visit, and each visit
takes at most 64 blocks and four bubble cycles. A channel is visited
again only after its previous visit has ended. ``WORST_LAG`` holds the
largest lag, in blocks, of a channel waiting for a visit, or 496 after an
overrun, since the host last cleared it.

5.4 Disable and overrun
-----------------------

DISABLE in ``CMD`` is a request. ``STATUS.STOPPING`` is set at once. A visit
of the channel in flight ends before its next block, a pending shadow commit
is cancelled, and the channel becomes INACTIVE when it is IDLE with no
write-back outstanding. Records of blocks processed before the stop are
delivered. An overrun halt takes the same steps, sets ``STATUS.CAUSE`` to
OVERRUN (1), and sets ``IRQ_STATUS.ERROR``. No record is written for a
channel after it has been halted.

5.5 Shadow commit
-----------------

The shadow row holds new values for five field groups. The host writes the
shadow row and the target block (``commit_target``), then writes the group
mask to ``COMMIT``. An accepted ``COMMIT`` also stores the mask in the shadow
row's ``commit_mask`` field, replacing whatever the host wrote there.

.. table:: Commit field groups

   ===== =========== ====================================================
   Bit   Group       Effect at apply
   ===== =========== ====================================================
   0     CARR_FREQ   rate row carrier frequency word := shadow word
   1     CODE_RATE   rate row code rate word := shadow word
   2     BAND        rate row band := shadow band
   3     EPOCH_ADJ   dynamic row ``prim_cnt`` += ``epoch_adj`` (mod 2^16)
   4     LOOP        loop row coefficients and mode := shadow values
   ===== =========== ====================================================

A commit gets an ERROR response and changes nothing when the channel is
inactive or stopping, when a commit is already pending, when the mask is zero, or when the
target is not ahead of the head of the channel's band. An accepted commit sets
``STATUS.COMMIT``. It applies in the write-back of the visit that holds the
first tracking dump whose dump block is at or after the target, exactly once,
to the selected groups only, and the commit clears in that write-back. The
new values are used from the block after the dump block, also when the
channel is visited again before the write-back has landed. A commit whose
target lies before a future start block applies at the channel's first
tracking dump. Because the target is ahead of the head when the commit is
accepted, the dump that applies it never depends on the schedule. A disable
cancels a pending commit.

6. Signal processing
====================

This section defines every value the engine computes. Sample n means the
absolute sample index 8k + i of sample i of block k. A visit's arithmetic
is the same whether a channel's blocks are processed in one visit or many.

6.1 Carrier NCO and mixer
-------------------------

The carrier phase is a 32-bit unsigned fraction of a cycle. The frequency
word w is a 32-bit two's complement number, and the carrier frequency is
w / 2^32 times the sample rate, so every word is accepted. For a block whose
starting phase is theta, sample i uses the phase theta + i w (mod 2^32). After
the block the phase is theta + 8 w (mod 2^32) and the cycle count
``carr_cycles`` grows by floor((theta + 8 w) / 2^32), computed with theta
unsigned and w signed (a value from -4 to +4). ``carr_cycles`` wraps modulo
2^32.

The top three bits p of the sample phase index the carrier table.

.. table:: Carrier table

   === ===== =====
   p   cos   sin
   === ===== =====
   0   +2    +1
   1   +1    +2
   2   -1    +2
   3   -2    +1
   4   -2    -1
   5   -1    -2
   6   +1    -2
   7   +2    -1
   === ===== =====

The mixer output of sample s is I = s cos(p) and Q = -s sin(p), with values in
{+-1, +-2, +-3, +-6}. It is carried in a three-bit sign and magnitude code and
widened to four-bit two's complement only at the adder tree input.

6.2 Code NCO and epochs
-----------------------

The code phase is a chip index c (0 to L-1, L the code length) and a 32-bit
fraction f. The code rate word r (0 to 0x4000_0000) is the code rate in chips
per sample times 2^32, so the chip index advances by at most 2 in a block. A
block starts from (c0, f0) and a stored flag e0. For i = 1 to 8,
f_i = (f_(i-1) + r) mod 2^32, and when that sum overflows the chip index
advances, c_i = (c_(i-1) + 1) mod L. Sample i of the block (0 to 7) has
code phase (c_i, f_i). Sample i is an epoch, the first sample of a new code
period, when i > 0 and the step into it advanced the chip index to zero, and
sample 0 is an epoch when e0 is set. After the block the state is
(c_8, f_8), and ``epoch_next`` is set when the step into sample 8 made an
epoch.

Because the code length is at least 64 chips and the rate at most a quarter
chip per sample, a code period lasts at least 256 samples, and a block holds
at most one epoch of any arm. A code length below 64 or a rate word above
0x4000_0000 is refused at enable (and a rate word above 0x4000_0000 is refused
at every host write of the rate or shadow row), so the engine never meets a
block with two epochs.

6.3 Code generator
------------------

Each channel has a tracking code and a data code, both produced for chip
index c.

*LFSR codes.* Three 14-bit registers A, B and B2 run in step. One step of a
register s with feedback mask t is s' = ((s << 1) | parity(s & t)) mod 2^14,
so stage 1 is bit 0. The output of a register is parity(s & o) with its output
mask o. A and B have their own feedback mask, output mask, initial state and
short-cycle length. B2 uses the feedback mask, output mask and short-cycle
length of B and its own initial state. At chip 0 the registers hold their
initial states and the short-cycle counters ``cnt_a`` and ``cnt_b`` are zero.
From chip c to chip c + 1 each register steps and its counter increments,
except that a register whose short-cycle length S is not zero and whose
counter equals S - 1 reloads its initial state and clears its counter. From
chip L - 1 to chip 0 every register reloads. The tracking code bit is
out(A) xor out(B) and the data code bit is out(A) xor out(B2). The dynamic
row holds the registers and counters for the chip of the next block's
sample 0, and both counters are zero at chip 0. While ``code_src`` selects a
memory code, the registers and counters hold their values.

*Memory codes.* The code RAM holds 32-chip words. Slot S starts at word
128 S, so a slot holds 4,096 chips, and chip c of a code in slot S is bit
c mod 32 of word 128 S + floor(c / 32). A code of L chips uses ceil(L / 4096)
consecutive slots. The tracking code comes from ``track_slot`` and the data
code from ``data_slot``. The engine prefetches code words into
``buf_track`` and ``buf_data`` of the dynamic row, whose contents are the
engine's own. After every host write of the dynamic row ``buf_valid`` must be
zero, and the engine then loads the buffers before the channel's next block,
which delays that visit's first block by a few cycles.

*Replica.* For sample n of the leading replica with code phase (c, f),
secondary index j and code bits b_t and b_d:

* tracking bit  t = b_t xor (``boc_en`` and f[31]) xor (``sec_en`` and
  ``sec_chips``\ [j]),
* data bit d = b_d xor (``boc_en`` and f[31]).

With a memory code and ``data_en`` clear, b_d is 0 and ``data_slot`` is not
read.

Bit 0 is the value +1 and bit 1 is -1. The BOC(1,1) subcarrier is therefore
+1 in the first half of every chip. The secondary index j counts the leading
code periods modulo ``sec_len``. It advances at every epoch of the leading
replica while ``sec_en`` is set, and holds while ``sec_en`` is clear. ``sec_idx`` of the dynamic row holds it for the next block's sample 0,
already advanced when that sample is an epoch (``epoch_next`` set).

6.4 Arms
--------

The code NCO produces the leading replica. Each arm uses the leading replica
delayed by a fixed number of samples, with de the E/L spacing and dv the
VE/VL spacing.

.. table:: Arm delays in samples

   ===== ============= ===========
   Arm   Large build   Small build
   ===== ============= ===========
   VE    0             --
   E     dv - de       0
   P     dv            de
   L     dv + de       2 de
   VL    2 dv          --
   DP    dv            --
   ===== ============= ===========

Arm a at sample n uses the leading tracking bit (the data bit for DP) of
sample n - d_a. The dynamic row keeps the leading replica of the 32 samples
before the next block: bit j of ``dline_track``, ``dline_data`` and
``dline_epoch`` holds sample 8k - 32 + j, where k is the next block. A host
that starts a channel writes these as it wants the first samples to see
them, usually zero.

6.5 Prompt epoch and dumps
--------------------------

Sample n is a prompt epoch when the leading replica's sample n - d_P was an
epoch. At every prompt epoch:

* ``prim_cnt`` increments modulo 2^16,
* if ``track_cnt`` + 1 equals ``track_len`` the tracking stream dumps and
  ``track_cnt`` clears, otherwise it increments,
* if ``data_en`` is set, ``data_cnt`` and ``data_len`` do the same for the
  data stream. With ``data_en`` clear ``data_cnt`` holds and DP keeps
  accumulating without a dump.

The tracking stream closes every arm except DP. The data stream closes DP.

6.6 Accumulation
----------------

Each arm a and each of I and Q has a product per sample, x_n = m_n r_n, where
m_n is the mixer output and r_n = +1 or -1 the arm's replica. For a block that
holds a prompt epoch at offset k (0 to 7) the block is split into a pre-epoch
sum over samples 0 to k-1 and a post-epoch sum over samples k to 7. Without a
prompt epoch the whole block is the pre-epoch sum and the post-epoch sum is
zero. Both are seven-bit values in the range -48 to +48.

The working accumulator of an arm is a 24-bit two's complement value and all
its sums wrap modulo 2^24. When the arm's stream dumps in the block, the dump
value is acc + pre and the accumulator becomes post. Otherwise the
accumulator becomes acc + pre + post. The accumulators are kept in the
dynamic row between visits.

6.7 Dump records
----------------

A dump produces one record of its stream.

.. table:: Record fields

   =========== ===================================================================
   Field       Value
   =========== ===================================================================
   seq         ``track_seq`` (or ``data_seq``) before the dump, which then
               increments modulo 2^16
   blk         index of the block that holds the prompt epoch
   offset      the epoch's sample offset in that block (0 to 7)
   values      dump values, I then Q, arms in the order VE, E, P, L, VL (large)
               or E, P, L (small); DP I and Q for the data stream
   =========== ===================================================================

The visit that holds a tracking dump ends with the dump block, so rate and
shadow updates apply from the next block.

7. Results
==========

Each channel has two result streams, tracking and data (large build only).
Each stream has its own double buffer, sequence number, ready flag and
visible half. A dump writes its record into the half that is not visible,
then makes that half visible, then sets the stream's ready bit in
``TRACK_READY`` or ``DATA_READY`` and ``IRQ_STATUS.RESULT``.

The host reads a record through the channel page. A read of the record's
first word (offset 0) selects the half that is visible at that moment, and
every later read of the same channel's record returns that half until the
first word of a record of the same stream is read again, for any channel.
Records stay readable after the channel is disabled. The next dump writes
the other half, so a record whose reading begins within one dump period of
its flip is consistent. The sequence number tells a late reader that it was
too slow. The result RAMs are not cleared by a core reset, so a record read
before the first dump of its stream after the reset returns undefined
values, and its ready bit is clear.

8. Register map
===============

8.1 Regions
-----------

The slave decodes ``HADDR[17:0]``. Only word accesses (``HSIZE`` = 2) to
word-aligned addresses are supported.

.. table:: Address regions

   ================= ================= ===============================================
   Start             End               Contents
   ================= ================= ===============================================
   0x0_0000          0x0_00FF          global registers
   0x1_0000          0x1_FFFF          channel pages, 0x400 bytes each
   0x2_0000          0x2_7FFF          code RAM window, word i at 0x2_0000 + 4 i
   0x3_0000          0x3_3FFF          measurement, reserved
   0x3_4000          0x3_7FFF          acquisition, reserved
   ================= ================= ===============================================

An access to an address that no register or row word occupies, to a
reserved region, to a channel that the build does not have or to a code RAM
word beyond ``CODE_SLOTS`` times 128 gets an ERROR response. An access with
another size, or to an unaligned address, gets an ERROR response. A write
that gets ERROR changes nothing. A write to a read-only register or a record
word completes with OKAY and is ignored. When an event sets a status or ready
bit in the same cycle as a write-one-to-clear of that bit, the bit stays set.

8.2 Global registers
--------------------

The global registers follow. Bits not listed read as zero and are ignored on
write.

.. table:: Global registers

   ====== ============== ==== ===================================================
   Offset Name           Type Fields
   ====== ============== ==== ===================================================
   0x000  ID             RO   0x5742_0001
   0x004  BUILD          RO   [7:0] channels, [11:8] arms, [13:12] bands,
                              [21:16] code RAM slots
   0x008  CTRL           RW   [0] RUN, [2:1] L1 format, [4:3] L5 format
                              (reads 0 in the small build); a format value
                              of 3 gets ERROR
   0x00C  BAND_STATUS    W1C  [0] L1 overflow, [1] L1 gap, [2] L5 overflow,
                              [3] L5 gap
   0x010  HEAD_L1        RO   next block index of band L1
   0x014  HEAD_L5        RO   next block index of band L5 (0 in the small build)
   0x018  THRESHOLD      RW   [6:0] visit start threshold, 1 to 64, reset 32;
                              another value gets ERROR
   0x01C  WORST_LAG      RC   [12:0] largest lag in blocks; any write clears it
   0x020  IRQ_STATUS     W1C  [0] RESULT, [1] MEAS, [2] ACQ, [3] ERROR
   0x024  IRQ_MASK       RW   [3:0] as IRQ_STATUS, reset 0
   0x030  ACTIVE_LO      RO   channels 31 to 0 not INACTIVE
   0x034  ACTIVE_HI      RO   channels 63 to 32 not INACTIVE
   0x040  TRACK_READY_LO W1C  tracking ready, channels 31 to 0
   0x044  TRACK_READY_HI W1C  tracking ready, channels 63 to 32
   0x048  DATA_READY_LO  W1C  data ready, channels 31 to 0
   0x04C  DATA_READY_HI  W1C  data ready, channels 63 to 32
   ====== ============== ==== ===================================================

Each interrupt output is the AND of its ``IRQ_STATUS`` and ``IRQ_MASK`` bits.

8.3 Channel page
----------------

Channel c occupies 0x1_0000 + 0x400 c. Row words hold the row's packed bits,
word w holding bits 32 w + 31 to 32 w. The bit position of every row field is
given in the register header ``sw/wb_gnss_regs.h`` and in section 9. Row words
beyond a row's width get ERROR.

.. table:: Channel page

   ====== ========= ==== ======================================================
   Offset Name      Type Contents
   ====== ========= ==== ======================================================
   0x000  CFG       RW   config row
   0x040  RATE      RW   rate row
   0x080  DYN       RW   dynamic row followed by the working accumulators
   0x100  SHADOW    RW   shadow row, with ``commit_target``
   0x140  LOOP      RW   loop row
   0x180  SEC       RW   secondary row
   0x1C0  CMD       WO   1 = ENABLE, 2 = DISABLE; another value gets ERROR
   0x1C4  STATUS    RO   [1:0] state, [2] STOPPING, [3] COMMIT, [4] WAITING,
                         [11:8] CAUSE
   0x1C8  COMMIT    WO   [4:0] group mask
   0x200  TRACK     RO   tracking record of the visible half
   0x280  DATA      RO   data record of the visible half (large build)
   ====== ========= ==== ======================================================

Reads of ``CMD`` and ``COMMIT`` return zero. A DISABLE of an inactive or
stopping channel completes with OKAY and has no effect.

A record reads as follows: word 0 holds ``seq`` in [15:0] and ``offset`` in
[18:16] with bits [31:19] zero, word 1 holds ``blk``, and words 2 on hold the dump values sign
extended to 32 bits, I then Q for each arm in record order.

The working accumulators follow the dynamic row fields in the same row: the
accumulator of arm a (record order, DP last) and component q (0 = I, 1 = Q)
occupies 24 bits starting at bit ``DYN_ROW_W`` + 48 a + 24 q.

9. Row layouts
==============

The row layouts are the packed structures of the package. Field offsets are
listed in ``sw/wb_gnss_regs.h`` and in ``doc/rows.rst``, both generated from
the package by ``sw/gen_regs.py``.

10. Where requests meet
=======================

.. table:: Outcomes of meeting requests

   ============================== =================================================
   Requests                       Outcome
   ============================== =================================================
   host and engine on one bank    the engine goes first; the host's access waits
                                  and completes within the bound of section 11
   host and engine on the code    the engine goes first, except that a host access
   RAM                            that has waited two cycles takes the next cycle.
                                  A host write to a slot that an active channel
                                  uses is not refused, and the engine may fetch
                                  the old or the new word
   commit and dump                decided by the target block alone (section 5.5)
   disable and visit              the visit ends before its next block; blocks
                                  already issued complete and their records are
                                  delivered
   host record read and dump      the first-word rule of section 7
   ENABLE and a running visit     cannot meet, because ENABLE is refused unless
                                  the channel is INACTIVE
   two dumps of one stream within the record of the first is overwritten in
   a short host read              the hidden half only after a second flip
   ============================== =================================================

11. Timing
==========

Reads of global registers complete with zero wait states. Writes whose value
is checked, and every access routed to a unit, insert wait states. The bound
on the wait states of every access is given in the table below, and the
top-level tests measure it. An ERROR response adds its two cycles after the
wait states.

.. table:: Wait-state bounds

   ========================== =========================================
   Access                     Wait states, at most
   ========================== =========================================
   global register read       0
   global register write      2
   ready register read        1
   ready register write       2
   record word read           2 + NUM_CHANNELS
   row word read              8
   row word write             14
   code RAM word              5
   CMD ENABLE                 57
   COMMIT                     33
   STATUS read                2
   CMD DISABLE                3
   ========================== =========================================

Row words, ENABLE and COMMIT reach the state banks in the one cycle of four
that the engine leaves free. A row word write is a read and a write of the
row, and ENABLE reads the config, rate, dynamic and secondary rows. A record read waits while dumps of the same stream are written into the half
being read, because dump writes go first. A channel cannot dump twice in one
unbroken run of such writes, which gives the bound.

12. Units of a later release
============================

*Loop assist.* A loop request is posted only when the dump visit's
write-back, including any shadow apply, has landed in the banks. The loop
then reads the rate and loop rows, so a dump that applies a commit is the
first dump to use the new coefficients and band. The channel stays in APPLY
until the loop's rate write has landed and is not visited meanwhile.

*Measurement.* Arming writes the record of a channel whose start block is
after the measurement index as missed at once, because that channel never
crosses the index.

*Acquisition.* The second peak is the largest cell outside a host-set window
of code phase (circular distance) and Doppler around the peak. A new peak
that falls inside the window of the old one does not demote the old one to
second peak.
