Track finder interface specification
====================================

The track finder takes the stubs of one phi sector of a six-layer barrel tracker on six input links, finds track
candidates with a Hough transform in (q/pT, phi), fits each candidate in r-phi and r-z with a linearized
least-squares fit, and sends the kept tracks on two output links in the frame and object format of Dahlia-PF's track
links. It accepts one event every 66 cycles, with no backpressure, and every event leaves at the same cycle after its
slot start, whatever the data.

This document is the reference for the reference model and the tests. Every width, rounding rule and tie-break that
changes what is seen at the ports is given here. Where a rule is the same as Dahlia-PF's, the Dahlia-PF interface
specification is cited by section and its rule applies word for word with the changes stated.

Arithmetic notation
-------------------

Every quantity below is an integer. ``a >> n`` is an arithmetic shift right, so it rounds towards minus infinity on
negative values. ``sat16(v)`` clamps v to -32768 to 32767. ``round(v)`` is floor(v + 0.5). Products and sums are
exact, and the hardware keeps enough bits that nothing wraps before the stated saturation.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``N_QPT``
     - 16
     - 8 to 32, even
     - Hough columns (q/pT bins)
   * - ``N_PHI``
     - 32
     - 16 to 64, power of two
     - Hough rows (phi bins)
   * - ``N_STUBS``
     - 64
     - 16 to 64
     - stubs kept per layer and event
   * - ``ORBIT_BX``
     - 3564
     - multiple of 6, at least 36
     - bunch crossings per orbit

We write ``HALF`` for ``N_QPT`` / 2 and ``RS`` for 16384 / ``N_PHI``, the height of a row in phi counts. Test builds
use ``ORBIT_BX`` 72.

Ports
-----

There is one clock. Both resets are synchronous and active high, and one cycle of either reset is enough. Every
input is sampled on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 440 MHz clock
   * - ``rst_core``
     - in
     - 1
     - core reset: timing, links, datapath, commit engine, live banks, counters, IRQ_STATUS
   * - ``rst_apb``
     - in
     - 1
     - APB reset: APB slave, shadow bank, EXPECTED_CRC, IRQ_MASK
   * - ``bx_marker``, ``orbit_marker``
     - in
     - 1 each
     - timing markers
   * - ``link_valid``, ``link_eoe``
     - in
     - 6 each
     - stub link l: word valid, end of event
   * - ``link_data``
     - in
     - 6 x 64
     - stub link l: word
   * - ``out_valid``, ``out_eoe``
     - out
     - 2 each
     - output link k: word valid, end of event
   * - ``out_data``
     - out
     - 2 x 64
     - output link k: word
   * - ``status_valid``
     - out
     - 1
     - event status valid, one cycle per event at its header cycle
   * - ``status``
     - out
     - see below
     - event status
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 13
     - APB byte address
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB write data, byte strobes, protection (ignored)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB read data, ready, error
   * - ``irq``
     - out
     - 1
     - interrupt, high while any unmasked IRQ_STATUS bit is set

Stub link l carries the stubs of layer l, l = 0 (innermost) to 5. The output links connect directly to the two track
links of Dahlia-PF (link k to Dahlia-PF link k).

Timing and schedule
-------------------

The timing unit, its lock and marker error rules, the slot start S, the first processed slot, the header window S to
S + 15 and the deadline D = S + 79 are those of the Dahlia-PF interface specification (Timing and the slot
schedule). Every processed slot gives one event, and every event gives one frame on each output link.

.. list-table:: Event schedule, counted from S
   :header-rows: 1

   * - Event time
     - Cycle
   * - header window of the stub links
     - S to S + 15
   * - deadline D (last possible stub word)
     - S + 79
   * - output header on both links, and the event status
     - S + 199
   * - output track j of a link
     - S + 200 + j, j below the header's count

The output header leaves at S + 199 for every event. The last output word of an event leaves at most at S + 263, so
the latency from the event's last input word to its last output word is at most 263 cycles.

Stub links
----------

The stub links follow the rules of the Dahlia-PF interface specification (Link frames and Expected event ID) word for
word with three changes. There are six links. The header type code of link l is 8 + l. A majority ID is an event ID
carried by the well-formed headers of at least four links. The objects of an accepted frame are the event's stubs of
that layer, and the dropped objects are dropped stubs.

.. list-table:: Stub word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:0
     - phi
     - signed, relative to the sector centre, 2 pi / 2^17 rad per count
   * - 25:14
     - r
     - unsigned, 0.5 mm per count
   * - 37:26
     - z
     - signed, 1 mm per count
   * - 41:38
     - bend
     - signed, strip units
   * - 59:42
     - reserved
     - ignored
   * - 63:60
     - 0
     - tells a stub from a header

The stub taken as object i of the frame of link l (from 0, in arrival order) has ID i on layer l. Stubs with an ID of
``N_STUBS`` or more are dropped and counted as dropped stubs. The others are the event's kept stubs.

Hough array
-----------

Every event has its own Hough array of ``N_QPT`` columns and ``N_PHI`` rows. Column c covers q/pT from
(c - ``HALF``) x_step to (c - ``HALF`` + 1) x_step, so column ``HALF`` - 1 and column ``HALF`` meet at zero. Row w
covers the phi at the reference radius from w x ``RS`` - 8192 to (w + 1) x ``RS`` - 8193. Configuration fields come
from the event's bank (Configuration words).

Fill
~~~~

For every kept stub (layer l, r, phi, z, bend) the array is filled as follows.

::

   d   = r - r_T
   g   = sat16((kr x d) >> 10)
   u   = sat16((g x x_step) >> 12)
   q_e = (phi << 4) + (e - HALF) x u + 131072          for every edge e = 0 to N_QPT
   w_e = q_e >> (4 + log2 RS)

g is the bending term K (r - r_T) with 12 fraction bits, in 1/16 phi counts per x unit (an x unit is 2^-16
GeV^-1), so g / 4096 is the shift in 1/16 phi counts for one x unit. u is the phi shift in 1/16 phi counts from one
column edge to the next, and w_e the row of the track line at column edge e (it may be negative or at least
``N_PHI``).

Column c takes the stub when window[l][bend + 8].first <= c <= window[l][bend + 8].last. It then fills row lo =
min(w_c, w_c+1) and, when max(w_c, w_c+1) > lo, row lo + 1. A row outside 0 to ``N_PHI`` - 1 is not filled. A row
edge belongs to the row above it, and both edges of a column are used, so a stub whose line passes exactly through a
column edge is filled in both columns that meet there. Rows past lo + 1 are never filled. This loses nothing as long
as |u| <= 16 ``RS``. With the default configuration |u| reaches 3,963 at r = 1080 mm in the default build and
7,926 at 8 columns, so every build meets it except 8 columns with 64 rows (16 ``RS`` = 4,096), where stubs of the
outer layers fill two rows at most in each column.

Cells
~~~~~

A cell (c, w) keeps per layer a hit count h (0, 1, 2 or 3, saturating) and the IDs of the first two stubs filled into
it. Stubs arrive in ID order, so id0 < id1. A fill into a layer of a cell that already holds two IDs raises h to 3 and
counts one cell overflow. Cell overflows are counted over the whole array, candidate or not.

The layer count of a cell is the number of layers with h > 0. A cell is a candidate when its layer count is at least
min_layers, where a configured min_layers below 4 counts as 4 and one above 6 as 6.

Readout
~~~~~~~

Lane 0 owns columns 0 to ``HALF`` - 1 and lane 1 columns ``HALF`` to ``N_QPT`` - 1. Each lane lists its candidates
walking outward from q/pT = 0 (lane 0 from column ``HALF`` - 1 down to column 0, lane 1 from column ``HALF`` up to
column ``N_QPT`` - 1) and, within a column, by ascending row. The first 64 candidates of a lane are fitted, and the
rest are readout truncations of the lane. A candidate carries its column c, its row w and, per layer, h and the two
IDs.

Fit
---

Residuals and selection
~~~~~~~~~~~~~~~~~~~~~~~

For a candidate in cell (c, w), layer l contributes stub id0 when h >= 1, and also stub id1 when h >= 2. For every such
stub, with g and u as in the fill:

::

   phi_c = w x RS + RS / 2 - 8192
   res   = ((phi - phi_c) << 4) + (((2c - N_QPT + 1) x u) >> 1)
   rr    = sat16(res)

rr is the phi residual to the cell's centre line in 1/16 phi counts. Of two stubs of a layer the one with the smaller
|rr| is selected, and id0 on a tie. The selected stub of layer l gives r_l, z_l, g_l and rr_l.

The hit pattern P is the set of layers with h >= 1 (bit l for layer l). It has at least four layers. Its index p is
the position of P among the 22 six-bit masks with four or more bits set, in ascending order of their value (mask 15
is pattern 0 and mask 63 is pattern 21). For a layer not in P, rr_l and z_l count as 0.

Parameters
~~~~~~~~~~

The weights of pattern p are W[p][0] to W[p][23], signed 16-bit: A_l = W[p][l], B_l = W[p][6 + l], C_l = W[p][12 + l]
and D_l = W[p][18 + l], summed over l = 0 to 5.

::

   dx   = sat16((sum A_l x rr_l) >> 14)       x units, 2^-16 GeV^-1
   dphi = sat16((sum B_l x rr_l) >> 14)       1/16 phi counts
   z0   = sat16((sum C_l x z_l) >> 10)        1/16 mm
   t    = sat16((sum D_l x z_l) >> 8)         tan(lambda), 2^-12

Post-fit residuals and chi-squared
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every layer l in P:

::

   e_l  = sat16(rr_l - dphi + ((g_l x dx) >> 12))
   f_l  = sat16((z_l << 4) - z0 - ((r_l x t) >> 9))
   chi2 = sum over l in P of min((e_l x e_l) >> e_shift_l, 2^20 - 1) + min((f_l x f_l) >> f_shift_l, 2^20 - 1)

chi2 has 24 bits and never saturates.

Cuts and duplicates
~~~~~~~~~~~~~~~~~~~

A candidate is rejected when chi2 > chi2_cut or |z0| > z0_max, so values exactly at a cut pass. A candidate that is
not rejected is a duplicate, and dropped, when dup_enable is set and its fitted point lies outside its own cell:

::

   x_c     = ((2c - N_QPT + 1) x x_step) >> 1
   x_fit   = x_c + dx
   x_lo    = (c - HALF) x x_step
   phi_fit = (phi_c << 4) + dphi
   phi_lo  = (w x RS - 8192) << 4

The point is inside when x_lo <= x_fit < x_lo + x_step and phi_lo <= phi_fit < phi_lo + 16 ``RS``. Every other
candidate is kept. So every fitted candidate is exactly one of rejected, duplicate or kept.

Track word
----------

A kept track becomes one object word in the Dahlia-PF object format (Dahlia-PF interface specification, Object
words), with the charge and the hit pattern in reserved bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 15:0
     - pT
     - 0.25 GeV per count, from |x_fit| below
   * - 25:16
     - eta
     - signed, 2 pi / 1024 per count, from t below
   * - 35:26
     - phi
     - global phi at r = 0, 2 pi / 1024 per count, below
   * - 45:36
     - z0
     - signed, 0.5 mm per count: clamp((z0 + 4) >> 3, -512, 511)
   * - 49:46
     - quality
     - 4 (layers in P - 3) + qc
   * - 50
     - charge
     - 1 when x_fit < 0
   * - 56:51
     - hit pattern
     - P, bit 51 + l for layer l
   * - 63:57
     - 0
     -

qc is 3 when chi2 <= chi2_cut >> 3, 2 when chi2 <= chi2_cut >> 2, 1 when chi2 <= chi2_cut >> 1, and 0 otherwise.

pT is 4 / |q/pT| in counts. With n = min(|x_fit|, 65536): n = 0 gives 65535. Otherwise, with p the position of the
leading one of n and i = ((n << (16 - p)) >> 8) mod 256, pT = min(65535, RECIP[i] >> p), where RECIP[i] =
round(2^26 / (256 + i + 0.5)).

eta is asinh(t / 4096) in counts of 2 pi / 1024. With a = min(|t|, 32767), E = ASINH_LO[a >> 3] when a < 8192 and
E = ASINH_HI[(a - 8192) >> 5] otherwise, where ASINH_LO[k] = round(asinh((8k + 4) / 4096) x 512 / pi) for k = 0 to
1023 and ASINH_HI[k] = round(asinh((8192 + 32k + 16) / 4096) x 512 / pi) for k = 0 to 767. eta is -E when t < 0
and E otherwise.

The global phi is the fitted phi at r = 0 plus the sector phi, rounded to 2 pi / 1024 and wrapped:

::

   krt  = (kr x r_T) >> 10
   phi0 = (phi_c << 4) + dphi + ((krt x x_fit) >> 12)
   phi  = (((phi0 + 1024) >> 11) + sector_phi) mod 1024

RECIP, ASINH_LO and ASINH_HI are constant tables in the design, generated with their generator.

Output frames
-------------

Lane k sends its kept tracks on output link k in the order of its candidate list. Each link sends one frame per
event: a header at S + 199 and then its tracks in consecutive cycles from S + 200, with ``out_valid`` high on every
word and ``out_eoe`` high on the last word (on the header when there is no track). ``out_valid`` is low between
frames, and ``out_eoe`` and ``out_data`` of a link carry no meaning while its ``out_valid`` is low. A lane keeps at
most 64 tracks, the most a Dahlia-PF frame takes, so nothing is truncated at the output.

.. list-table:: Output header word
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - count, the tracks of this link in the event (0 to 64)
   * - 15:8
     - epoch of the event's configuration
   * - 16
     - event ID not learned
   * - 17, 18, 19
     - short, long and misaligned flag of any of the six stub links
   * - 20
     - timing error flag
   * - 31:21
     - 0
   * - 43:32
     - BX of the slot start
   * - 59:44
     - event ID
   * - 63:60
     - 1 (track type)

The event ID is the expected event ID of the slot when it is learned, as it stood at the slot start. Before that it
is the slot's own majority ID when the slot has one, and 0 otherwise. The timing error flag is raised when a marker
error occurred in the event's slot span S to S + 65. The link flags and their rules are Dahlia-PF's.

Event status
------------

``status_valid`` is high for one cycle per event, at S + 199, and ``status`` carries the event's tag and every
count of its balance. ``status`` carries no meaning while ``status_valid`` is low.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - event_id, bx, epoch
     - 16, 12, 8
     - as in the output header
   * - id_learned
     - 1
     - the event ID was learned at the slot start
   * - link_flags
     - 18
     - bits 3l to 3l + 2: short, long and misaligned flag of link l
   * - timing_err
     - 1
     - as in the output header
   * - dropped
     - 10
     - dropped stubs of the event (link rules and IDs of ``N_STUBS`` or more)
   * - overflow
     - 15
     - cell overflows of the event
   * - candidates[k]
     - 11
     - candidates of lane k
   * - truncated[k]
     - 11
     - readout truncations of lane k, max(0, candidates - 64)
   * - rejected[k], duplicates[k], tracks[k]
     - 7 each
     - fitted candidates of lane k that were rejected, duplicates or kept

The balance holds for every event and lane: candidates = truncated + rejected + duplicates + tracks. The packed
order of the status port is the order of the table, event_id in the most significant bits, with lane 1 above lane 0
inside each per-lane field.

Configuration
-------------

Every configuration field is held three times: in the shadow bank, which software writes, and in two live banks A (0)
and B (1), one of them active. An event takes the active bank and the epoch at its slot start and uses that bank for
everything, from the bend windows at the fill to the sector phi at the formatting.

Configuration words
~~~~~~~~~~~~~~~~~~~

The shadow and live windows hold 512 words. Unused bits and unused words read as 0 and are ignored on writes.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Default
   * - 0
     - 15:0
     - kr, unsigned, K in 1/16 phi counts per x unit and 0.5 mm, 10 fraction bits
     - 6088 (K = 0.57 rad per m per GeV^-1)
   * - 1
     - 11:0
     - r_T, reference radius, 0.5 mm
     - 1160 (580 mm)
   * - 2
     - 15:0
     - x_step, column width in x units
     - (131072 + 3 ``N_QPT`` / 2) / (3 ``N_QPT``) rounded down (2731 at 16 columns, pT above 3 GeV)
   * - 3
     - 2:0, 8
     - min_layers, dup_enable
     - 5, 1
   * - 4
     - 23:0
     - chi2_cut
     - 128
   * - 5
     - 15:0
     - z0_max, 1/16 mm
     - 3200 (200 mm)
   * - 6
     - 9:0
     - sector_phi, 2 pi / 1024
     - 0
   * - 7
     - 5l + 4 to 5l
     - e_shift of layer l
     - 11
   * - 8
     - 5l + 4 to 5l
     - f_shift of layer l
     - 8 for layers 0 to 2, 16 for layers 3 to 5
   * - 16 + 8l + j
     - 4:0, 12:8, 20:16, 28:24
     - window[l][2j].first, .last, window[l][2j + 1].first, .last
     - 0, ``N_QPT`` - 1 for every entry
   * - 64 + 12p + j
     - 15:0, 31:16
     - W[p][2j], W[p][2j + 1]
     - least-squares weights below

Default weights
~~~~~~~~~~~~~~~

The default weights are the unweighted least-squares solutions for the nominal layer radii R_l = 230, 350, 500, 680,
880 and 1080 mm (460 to 2160 counts) with the default kr and r_T. For pattern P, with G_l = sat16((kr x (2 R_l -
r_T)) >> 10) / 4096 (R_l in mm):

* r-phi: the rows (1, -G_l) for l in P give M, and (M^T M)^-1 M^T = [B; A] over the layers of P;
* r-z: the rows (1, R_l) give N, and (N^T N)^-1 N^T = [C; D'] with D' per mm.

W[p][l] = round(A_l x 2^14), W[p][6 + l] = round(B_l x 2^14), W[p][12 + l] = round(C_l x 2^14) and W[p][18 + l] =
round(D'_l x 2^20), computed in double precision and clamped to 16 bits. Weights of layers outside P are 0. Software
computes its weights the same way from its own constants.

Commit
~~~~~~

The commit follows the Dahlia-PF interface specification (Commit) with these changes. The copy runs over words 0 to
511, and the CRC covers the 2,048 bytes of those words as read back, each word least significant byte first. An event
is in flight from its slot start S to its header cycle S + 199, so at most four events are in flight.

The phases have exact cycles. A COMMIT accepted in cycle t starts the drain in cycle t + 1. The in-flight count of a
bank rises in the cycle after the slot start of an event that takes it and falls in the cycle after the event's header
cycle. The drain ends in the first cycle c >= t + 1 in which the count of the inactive bank is 0, and the words are
copied in cycles c + 1 to c + 512. The decision falls in the first cycle at or after c + 512 that is the cycle before
the slot start of an orbit boundary (S - 1), and STATUS shows the orbit wait from the cycle after the copy to that
cycle. As in Dahlia-PF, no cycle before the lock is an S - 1. LAST_CRC takes the CRC of the copy in the cycle after
its last word, so a commit aborted in its orbit wait leaves LAST_CRC changed, and one aborted in the drain or the
copy does not. A core reset clears LAST_CRC and STATUS bit 6, and an APB reset leaves both alone.

Registers
---------

The APB slave, its timing, its error rules and the requests that meet are those of the Dahlia-PF interface
specification (Registers, Requests that meet), with the address map below. Every transfer takes exactly one wait
state. A transfer is decoded in the first cycle of its access phase (the decode cycle A), where a read samples its
register and a write takes effect at its end, and it completes with ``pready`` high in A + 1, so access phases start
at least three cycles apart.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x44505401
   * - 0x004
     - BUILD0
     - RO
     - N_QPT (7:0), N_PHI (15:8), N_STUBS (23:16)
   * - 0x008
     - BUILD1
     - RO
     - tracks per lane, 64 (7:0), ORBIT_BX (27:16)
   * - 0x00C
     - CTRL
     - WO, reads 0
     - bit 0 COMMIT, bit 1 CLEAR_COUNTERS
   * - 0x010
     - STATUS
     - RO
     - as Dahlia-PF's STATUS
   * - 0x014
     - EXPECTED_CRC
     - RW
     - CRC that the next commit must match
   * - 0x018
     - LAST_CRC
     - RO
     - CRC of the last copy
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - bit 0 commit applied, bit 1 commit rejected, bit 2 link error (an event with any link flag), bit 3 timing
       error (an event with the timing flag)
   * - 0x024
     - IRQ_MASK
     - RW
     - interrupt enables, same bits
   * - 0x040
     - CNT_EVENTS
     - RO
     - events
   * - 0x044
     - CNT_DROPPED
     - RO
     - dropped stubs
   * - 0x048
     - CNT_OVERFLOW
     - RO
     - cell overflows
   * - 0x04C
     - CNT_CANDIDATES
     - RO
     - candidates, both lanes
   * - 0x050
     - CNT_TRUNCATED
     - RO
     - readout truncations, both lanes
   * - 0x054
     - CNT_REJECTED
     - RO
     - rejected fits, both lanes
   * - 0x058
     - CNT_DUPLICATES
     - RO
     - duplicates, both lanes
   * - 0x05C
     - CNT_TRACKS
     - RO
     - output tracks, both links
   * - 0x060
     - CNT_TIMING
     - RO
     - marker error cycles
   * - 0x064
     - CNT_APPLIED
     - RO
     - applied commits
   * - 0x068
     - CNT_COMMITS_REJECTED
     - RO
     - rejected commits
   * - 0x06C + 4l
     - CNT_LINK l
     - RO
     - events with any flag on link l, l from 0 to 5
   * - 0x800 + 4i
     - SHADOW i
     - RW
     - shadow configuration word i
   * - 0x1000 + 4i
     - LIVE i
     - RO
     - word i of the active live bank

Counters are 32 bits and saturate. The event counters count at the event's header cycle, CNT_TIMING counts cycles
with a marker error, and the commit counters count at the commit decision. Their other rules are Dahlia-PF's.

A read returns the register as it stands in its decode cycle. The registers that change on their own change at the
end of these cycles: the event counters at the header cycle S + 199, CNT_TIMING at the cycle with the marker error,
LAST_CRC at the last copy cycle, and STATUS, LIVE i and the commit counters at the decision cycle (STATUS also at the
COMMIT's decode cycle and the ends of the drain and the copy). For example, CNT_EVENTS read with its decode cycle in
S + 199 returns the count without the event of slot S, although it completes in S + 200, and a read decoded in S + 200
includes it.

Interrupts
~~~~~~~~~~

IRQ_STATUS bits 2 and 3 are set by the event whose status leaves at S + 199 and read as set from S + 200. Bits 0 and
1 are set by the commit decision in the cycle before the slot start S of the orbit boundary and read as set from S.
``irq`` is high in exactly the cycles in which IRQ_STATUS and IRQ_MASK share a set bit, so it follows a set in the
same cycle as IRQ_STATUS, and a W1C clear or an IRQ_MASK write from the cycle after its decode cycle. A set and a W1C
clear of one bit in the same cycle leave the bit set.

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does
   * - ``rst_core`` alone
     - Unlocks the timing, forgets the event ID, empties every pipeline (events in flight are lost and never output),
       aborts a pending commit, returns both live banks to their defaults, makes bank A active with epoch 0, and
       clears the counters and IRQ_STATUS. The shadow bank, EXPECTED_CRC and IRQ_MASK keep their contents. Link words
       and markers are ignored while it is high, and both output links and ``status_valid`` stay low from its first
       cycle until the header of the first event processed after it.
   * - ``rst_apb`` alone
     - Returns the shadow bank to its defaults, EXPECTED_CRC and IRQ_MASK to 0, and aborts a pending commit. The live
       banks, the epoch, the counters, IRQ_STATUS and the datapath are untouched. ``pready`` is low while it is
       high, and no transfer is decoded or completes.

A transfer in its wait state meets a reset as in Dahlia-PF (Resets). A transfer whose decode cycle falls in an APB
reset is decoded in the first cycle after it. One whose completion cycle is the first cycle of an APB reset has
already taken effect, and it is decoded again in the first cycle after the reset and completes one cycle later with
the response of that decode. A core reset only changes the response of a transfer decoded while it is high. The first
cycle after either reset can be a decode cycle and accepts a link word, as in Dahlia-PF.
