Calorimeter trigger interface specification
===========================================

The calorimeter trigger takes the ECAL and HCAL trigger towers of one phi sector of a barrel calorimeter, with a
halo, on four input links. In every event it finds EM clusters, hadronic clusters and jets, and forms the sector's
energy sums. The EM and hadronic clusters leave on two output links in the frame and object format of Dahlia-PF's
EM-cluster and hadronic-cluster links, and the jets and sums leave on a third link. The block accepts one event every
66 cycles with no backpressure, and the headers of every event leave at the same cycle after its slot start, whatever
the data.

This document is the reference for the reference model and the tests. Every width, rounding rule and tie-break that
changes what is seen at the ports is given here. Where a rule is the same as Dahlia-PF's, the Dahlia-PF interface
specification is cited by section and its rule applies word for word with the changes stated.

Arithmetic notation
-------------------

Every quantity is an integer. ``a >> n`` is an arithmetic shift right, so it rounds towards minus infinity.
``round(v)`` is floor(v + 0.5). ``sat20(v)`` clamps v to -524288 to 524287. Sums and products are exact, and the
hardware keeps enough bits that nothing wraps before the stated saturation.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``N_ETA``
     - 32
     - 16 to 32, even
     - grid rows in eta
   * - ``N_CORE``
     - 8
     - 4 or 8
     - core columns in phi, so 16 or 8 sectors tile the ring of 64 towers
   * - ``N_JETS``
     - 12
     - 4 to 16
     - jets sent per event
   * - ``OUT_DELAY``
     - 199
     - ``OUT_DELAY_MIN`` (142) to 240
     - cycles from the slot start to the output headers
   * - ``ORBIT_BX``
     - 3564
     - multiple of 6, 36 to 4092
     - bunch crossings per orbit

We write ``C`` for ``N_CORE`` + 14, the number of grid columns (22 at the default), and ``H`` for ``N_ETA`` / 2.
Test builds use ``ORBIT_BX`` 72.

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
     - 4 each
     - tower link l: word valid, end of event
   * - ``link_data``
     - in
     - 4 x 64
     - tower link l: word
   * - ``out_valid``, ``out_eoe``
     - out
     - 3 each
     - output link k: word valid, end of event
   * - ``out_data``
     - out
     - 3 x 64
     - output link k: word
   * - ``status_valid``
     - out
     - 1
     - event status valid, one cycle per event at its header cycle
   * - ``status``
     - out
     - 118
     - event status
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 11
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

Output link 0 carries the hadronic clusters and connects to Dahlia-PF's link 2. Output link 1 carries the EM
clusters and connects to Dahlia-PF's link 3. Output link 2 carries the jets and the sums.

Timing and schedule
-------------------

The timing unit, its lock and marker error rules, the slot start S, the first processed slot, the header window S to
S + 15 and the deadline D = S + 79 are those of the Dahlia-PF interface specification (Timing and the slot
schedule). Every processed slot gives one event, and every event gives one frame on each output link and one event
status.

.. list-table:: Event schedule, counted from S
   :header-rows: 1

   * - Event time
     - Cycle
   * - header window of the tower links
     - S to S + 15
   * - object word i of every link leaves the event builder
     - S + 17 + i
   * - grid row e complete
     - S + 18 + 2e
   * - output headers on all three links, and the event status
     - S + ``OUT_DELAY``
   * - output word j of a link (after the header)
     - S + ``OUT_DELAY`` + 1 + j

The last output word leaves at most at S + ``OUT_DELAY`` + 33 on the cluster links and S + ``OUT_DELAY`` +
``N_JETS`` + 2 on the jet link, at most S + 273 over the allowed range, so the latency from the event's last input
word to its last output word is at most 300 cycles whenever the event has an input word at or after S + 0. At the
default it is at most S + 232.

``OUT_DELAY_MIN`` follows from the pipeline. The last results of an event are the jets of its last grid rows, decided
from the first rows of the next event's stream (see Row stream), and the sorted jets and sums of event k are complete
by cycle S + 140. The output lanes take an event's counts in the cycle before its header, one cycle after the last
of them can arrive, so the smallest allowed value is 142.

Tower links and the grid
------------------------

The four links follow the frame rules of the Dahlia-PF interface specification (Link frames) with type code 5 on
every link, and the event ID is learned from three of the four links. Object words carry no header-shaped pattern,
because bits 63 to 60 are 0.

The grid has ``N_ETA`` rows and ``C`` columns. Row e covers eta counts 16 (e - H) to 16 (e - H) + 15, and its
centre is 16 (e - H) + 8. Column j is ring tower t(j) = (``sector_tower`` + j - 7) mod 64, which covers phi counts
16 t to 16 t + 15 with its centre at 16 t + 8. Columns 7 to 6 + ``N_CORE`` are the core. Seeds are found only in core
towers and the sums take only core towers. A position outside the grid (a row below 0 or at or above ``N_ETA``, or a
column below 0 or at or above ``C``) reads as a tower with zero energy and no saturation.

Object word 2e + w of link l (w = 0 or 1) carries the towers of row e in columns 3 (2l + w) + s, s = 0, 1, 2.

.. list-table:: Tower word
   :header-rows: 1

   * - Bits
     - Field
   * - 20s + 9 to 20s
     - ECAL Et of tower s, 0.5 GeV per count, 1023 is saturated
   * - 20s + 19 to 20s + 10
     - HCAL Et of tower s, 0.5 GeV per count, 1023 is saturated
   * - 63:60
     - 0

Words at index 2 ``N_ETA`` or above, and towers in columns at or above ``C``, are ignored. A word that the event
builder does not deliver (a short frame, a rejected frame, a silent link) reads as three towers of zero energy, and
the event's link flags say so. So a full event is 2 ``N_ETA`` words per link, and a link may send up to 64.

Towers
------

Each grid tower (e, j) is prepared from its raw ECAL and HCAL values ``ecal_in`` and ``hcal_in`` with the event's
configuration:

* a tower whose bit j of mask word e is set is masked: its E and H are 0 and it is not saturated;
* otherwise E = ``ecal_in`` when ``ecal_in`` >= ``ecal_thr`` and 0 otherwise, and H = ``hcal_in`` when ``hcal_in`` >=
  ``hcal_thr`` and 0 otherwise;
* the tower's ECAL is saturated when it is not masked and ``ecal_in`` = 1023, and likewise its HCAL;
* the total Et is T = E + H, saturated when either part is.

A saturated part keeps its value 1023 in every sum, and the saturation flag of a sum is the OR of the saturation
flags of the parts it adds. The event counts every masked grid tower (0 to ``N_ETA`` x ``C``) and every grid tower
with a saturated part.

Row stream
----------

The towers of row e of event k are complete in cycle S + 18 + 2e. Rows form one continuous stream of row slots, one
every two cycles, 33 per event: slot s of event k completes in S + 18 + 2s, for s from 0 to 32. Slots 0 to ``N_ETA``
- 1 are the grid rows, and the others carry no towers. So event k + 1's slot 0 follows event k's slot 32 two cycles
later, and the stream runs whether or not any word arrived. Every slot carries its event's parity, its index and
its event's configuration bank.

A finder decides centre row c once the slots it needs after c are in: slot c + 2 for EM clusters, c + 5 for hadronic
clusters and c + 7 for jets. For event k's last rows those are slots of event k + 1, and for event k + 1's first rows
the rows before them are event k's. In every sum, maximum and comparison below, a row of another event reads as a
row outside the grid, so no result depends on two events.

Local maxima
------------

A core tower (c, j) is a seed of value V (E for EM clusters, the residual R for hadronic clusters, T for jets) and
radius r (2 for clusters, 4 for jets) when V(c, j) is at least the seed threshold and, for every other position
(c', j') with \|c' - c\| <= r and \|j' - j\| <= r:

* V(c, j) > V(c', j') when (c', j') comes before (c, j) in raster order, that is c' < c, or c' = c and j' < j;
* V(c, j) >= V(c', j') when it comes after.

Positions outside the grid read as 0. So of two equal towers only one can be a seed, two cluster seeds of one kind
are at least 3 towers apart in eta or phi, and two jet seeds at least 5. An event has at most 11 x 3 = 33 clusters
of each kind and 7 x 2 = 14 jets at the default.

Sums over a window are written S3, S5 and S9 for the 3 x 3, 5 x 5 and 9 x 9 sums centred on the seed.

EM clusters
-----------

EM seeds use V = E and ``em_seed_thr``. For a seed, E3 = S3(E), H3 = S3(H) and T5 = S5(T), and:

* H/E passes when 64 H3 <= ``hoe_max`` x E3;
* the cluster is isolated when 64 (T5 - E3) <= ``iso_max`` x E3.

A seed whose H/E passes is sent as an EM cluster. A seed that fails is counted in ``em_failed`` and is not sent.

Hadronic clusters
-----------------

The EM seeds are also found, with the same rules and H/E test, in the three halo columns on each side of the core
(columns 4 to 6 and 7 + ``N_CORE`` to 9 + ``N_CORE``). These halo clusters are never sent or counted here, because
they are the clusters that the neighbouring sectors send, but they cover towers like the sent ones. A tower is
covered when it lies in the 3 x 3 of an EM cluster of the same event that passes H/E, with its seed in columns 4 to
9 + ``N_CORE``. Its residual is R = H when it is covered and R = E + H otherwise, saturated when its HCAL is, or when
it is not covered and its ECAL is. Hadronic seeds use V = R and ``had_seed_thr``, and every hadronic seed is sent,
with R3 = S3(R). So the energy of a tower reaches the two cluster links of the ring at most once, also where an EM
cluster of one sector lies next to a hadronic cluster of the next.

Cluster words
-------------

A cluster word has the Dahlia-PF object layout (Dahlia-PF interface specification, Object words):

.. list-table::
   :header-rows: 1

   * - Field
     - EM cluster
     - Hadronic cluster
   * - pT (15:0)
     - 2 E3, or 0xFFFF when E3 is saturated
     - 2 R3, or 0xFFFF when R3 is saturated
   * - eta (25:16)
     - 16 (c - H) + 8 + d_eta
     - the same
   * - phi (35:26)
     - 16 t(j) + 8 + d_phi
     - the same
   * - z0 (45:36)
     - 0
     - 0
   * - quality (49:46)
     - bit 0 H/E passed (always 1), bit 1 isolated, bit 2 E3 saturated, bit 3 0
     - bit 2 R3 saturated, others 0
   * - 63:50
     - 0
     - 0

The shift d_eta is +4 when V(c + 1, j) > V(c - 1, j), -4 when V(c + 1, j) < V(c - 1, j), and 0 on a tie. d_phi is
the same with V(c, j + 1) and V(c, j - 1). V is the value the cluster was seeded on, and positions outside the grid
or of another event read as 0. Eta is written as a 10-bit two's complement number.

Jets
----

Jet seeds use V = T, radius 4 and ``jet_seed_thr``. For a seed at (c, j):

* raw = S9(T);
* the four strips are the 3 x 9 blocks just outside the window: rows c + 5 to c + 7 and rows c - 7 to c - 5, each
  over columns j - 4 to j + 4, and columns j + 5 to j + 7 and columns j - 7 to j - 5, each over rows c - 4 to c + 4;
* the pile-up estimate pu is the sum of the four strip sums minus the largest strip sum;
* sub = raw - pu when raw > pu, and 0 otherwise;
* the \|eta\| bin is b = c - H when c >= H, and H - 1 - c otherwise;
* the Et bin k is the number of the seven edges ``et_edge``\[0..6] that are at most sub (the edges need not be in
  order);
* pT = 0xFFFF when S9(T) is saturated, and min(0xFFFF, (sub x ``calib``\[b][k] + 64) >> 7) otherwise.

A jet with pT < ``jet_thr`` is counted in ``jets_below`` and dropped. The others are the event's kept jets.

.. list-table:: Jet word
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - pT, 0.25 GeV per count
   * - 25:16
     - eta, 16 (c - H) + 8
   * - 35:26
     - phi, 16 t(j) + 8
   * - 45:36
     - 0
   * - 49:46
     - bit 0 edge (c < 7 or c > ``N_ETA`` - 8, so a strip reaches outside the grid), bit 2 saturated, bits 1 and 3 0
   * - 63:50
     - 0

Only the 9 x 9 window decides saturation. A saturated tower in a strip enters pu with its value 1023.

Jet sorter
~~~~~~~~~~

The kept jets are ordered by pT, highest first, and on equal pT the earlier seed in raster order comes first. The
first ``N_JETS`` are sent (``jets_sent``) and the others are counted in ``jets_truncated``.

Sums
----

The HT jets are the kept jets, sent or truncated, with pT >= ``ht_min`` and b <= ``ht_eta_max``. With COS and SIN the
constant tables below:

* HT = min(524287, (sum of pT + 1) >> 1);
* MHT x = sat20(-round(sum of pT x COS[t(j)] / 4096)), and MHT y the same with SIN;
* ET = min(524287, sum of T over every core tower of the grid);
* MET x = sat20(-round(sum of T x COS[t(j)] / 2048)) over the same towers, and MET y the same with SIN.

round() of a quotient is floor(sum / 2^n + 0.5), computed as (sum + 2^(n-1)) >> n. All sums are in 0.5 GeV counts.
COS[t] = round(2048 cos(2 pi (t + 0.5) / 64)) and SIN[t] = round(2048 sin(2 pi (t + 0.5) / 64)), for t from 0 to
63, evaluated in double precision. The tables are generated once into the RTL.

.. list-table:: Sums word
   :header-rows: 1

   * - Bits
     - HT word
     - ET word
   * - 18:0
     - HT
     - ET
   * - 38:19
     - MHT x, two's complement
     - MET x, two's complement
   * - 58:39
     - MHT y, two's complement
     - MET y, two's complement
   * - 59
     - a jet counted in HT is saturated
     - a core tower has a saturated part
   * - 63:60
     - 0
     - 0

Output frames
-------------

Each output link sends one frame per event: a header at S + ``OUT_DELAY`` and its words in consecutive cycles from
S + ``OUT_DELAY`` + 1, with ``out_valid`` high on every word and ``out_eoe`` high on the last word (on the header
when the count is 0). ``out_valid`` is low between frames, and ``out_eoe`` and ``out_data`` of a link carry no
meaning while its ``out_valid`` is low. The three headers of an event leave in the same cycle.

* Link 0: type 2, the hadronic clusters in raster order of their seeds.
* Link 1: type 3, the EM clusters in raster order of their seeds.
* Link 2: type 6, the sent jets in sorter order, then the HT word, then the ET word, so its count is ``jets_sent`` +
  2.

.. list-table:: Output header word
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - count, the words after the header
   * - 15:8
     - epoch of the event's configuration
   * - 16
     - event ID not learned
   * - 17, 18, 19
     - short, long and misaligned flag of any of the four tower links
   * - 20
     - timing error flag
   * - 31:21
     - 0
   * - 43:32
     - BX of the slot start
   * - 59:44
     - event ID
   * - 63:60
     - type

The event ID, the not-learned bit and the timing error flag follow the track finder interface specification (Output
frames). The link flags and their rules are Dahlia-PF's.

Event status
------------

``status_valid`` is high for one cycle per event, at S + ``OUT_DELAY``, and ``status`` carries the event's tag and
every count of its balance. ``status`` carries no meaning while ``status_valid`` is low. The packed order is the order
of the table, event_id in the most significant bits.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - event_id, bx, epoch
     - 16, 12, 8
     - as in the output headers
   * - id_learned
     - 1
     - the event ID was learned at the slot start
   * - link_flags
     - 12
     - bits 3l to 3l + 2: short, long and misaligned flag of link l
   * - timing_err
     - 1
     - as in the output headers
   * - dropped
     - 10
     - words dropped by the link rules
   * - masked, saturated
     - 10 each
     - masked grid towers, grid towers with a saturated part
   * - em_sent, em_failed
     - 6 each
     - EM seeds sent, EM seeds that failed H/E
   * - had_sent
     - 6
     - hadronic clusters sent
   * - jets_found, jets_below, jets_sent, jets_truncated
     - 5 each
     - jet seeds, jets below ``jet_thr``, jets sent, kept jets past ``N_JETS``

The balance holds for every event: the EM link's count is ``em_sent``, the hadronic link's is ``had_sent``, the jet
link's is ``jets_sent`` + 2, and ``jets_found`` = ``jets_below`` + ``jets_sent`` + ``jets_truncated``.

Configuration
-------------

Every configuration field is held in the shadow bank, which software writes, and in two live banks A (0) and B (1),
one of them active. An event takes the active bank and the epoch at its slot start and uses that bank for
everything, from the mask and thresholds of its rows to the sums and headers.

Configuration words
~~~~~~~~~~~~~~~~~~~

The shadow and live windows hold 128 words. Unused bits and unused words read as 0 and are ignored on writes.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Default
   * - 0
     - 9:0, 25:16
     - ``ecal_thr``, ``hcal_thr``, 0.5 GeV
     - 1, 1
   * - 1
     - 9:0, 26:16
     - ``em_seed_thr``, ``had_seed_thr``, 0.5 GeV
     - 4, 6
   * - 2
     - 10:0
     - ``jet_seed_thr``, 0.5 GeV
     - 10
   * - 3
     - 7:0, 23:16
     - ``hoe_max``, ``iso_max``, 1/64
     - 16, 32
   * - 4
     - 15:0
     - ``jet_thr``, 0.25 GeV
     - 60
   * - 5
     - 15:0, 20:16
     - ``ht_min`` (0.25 GeV), ``ht_eta_max``
     - 120, 15
   * - 6
     - 5:0
     - ``sector_tower``
     - 0
   * - 8 + k
     - 17:0
     - ``et_edge``\[k], k from 0 to 6, 0.5 GeV
     - 20, 40, 60, 80, 120, 160, 240
   * - 16 + e
     - 21:0
     - tower mask of row e, bit j for column j, e from 0 to 31
     - 0
   * - 64 + 4b + k / 2
     - 9:0, 25:16
     - ``calib``\[b][k] for even k, and ``calib``\[b][k + 1], 8 fraction bits
     - 256 (1.0)

Mask bits of columns at or above ``C`` and mask words of rows at or above ``N_ETA`` are stored and ignored.
Calibration entries with b >= H are stored and never used.

Commit
~~~~~~

The commit follows the Dahlia-PF interface specification (Commit) with the changes of the track finder interface
specification (Commit), except that the copy runs over words 0 to 127 in cycles c + 1 to c + 128, the CRC covers the
512 bytes of those words as read back, each word least significant byte first, and an event is in flight from its
slot start S to its header cycle S + ``OUT_DELAY``, so at most four events are in flight.

Registers
---------

The APB slave, its timing with one wait state, its error rules, the requests that meet and the counter rules are
those of the track finder interface specification (Registers), with the address map below.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x44504301
   * - 0x004
     - BUILD0
     - RO
     - N_ETA (7:0), N_CORE (15:8), N_JETS (23:16)
   * - 0x008
     - BUILD1
     - RO
     - OUT_DELAY (9:0), ORBIT_BX (27:16)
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
     - dropped words
   * - 0x048
     - CNT_MASKED
     - RO
     - masked towers
   * - 0x04C
     - CNT_SATURATED
     - RO
     - towers with a saturated part
   * - 0x050
     - CNT_EM_SENT
     - RO
     - EM clusters sent
   * - 0x054
     - CNT_EM_FAILED
     - RO
     - EM seeds that failed H/E
   * - 0x058
     - CNT_HAD_SENT
     - RO
     - hadronic clusters sent
   * - 0x05C
     - CNT_JETS_FOUND
     - RO
     - jet seeds
   * - 0x060
     - CNT_JETS_BELOW
     - RO
     - jets below ``jet_thr``
   * - 0x064
     - CNT_JETS_SENT
     - RO
     - jets sent
   * - 0x068
     - CNT_JETS_TRUNCATED
     - RO
     - kept jets past ``N_JETS``
   * - 0x06C
     - CNT_TIMING
     - RO
     - marker error cycles
   * - 0x070
     - CNT_APPLIED
     - RO
     - applied commits
   * - 0x074
     - CNT_COMMITS_REJECTED
     - RO
     - rejected commits
   * - 0x078 + 4l
     - CNT_LINK l
     - RO
     - events with any flag on link l, l from 0 to 3
   * - 0x200 + 4i
     - SHADOW i
     - RW
     - shadow configuration word i
   * - 0x400 + 4i
     - LIVE i
     - RO
     - word i of the active live bank

The event counters count at the event's header cycle S + ``OUT_DELAY``, from the event status.

Interrupts
~~~~~~~~~~

The interrupt rules are those of the track finder interface specification (Interrupts), with the event bits set by
the event whose status leaves at S + ``OUT_DELAY``.

Resets
------

The reset rules are those of the track finder interface specification (Resets), with three output links. After a
core reset the stream of row slots starts again with the first processed slot, so no row of an event from before the
reset enters a window.
