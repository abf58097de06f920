Dahlia-PF interface specification
=================================

Dahlia-PF takes the tracks, calorimeter clusters and muons of one eta-phi sector on five input links and sends the
`N_OUT` (64) highest-pT pile-up-weighted particle candidates of each event on one output stream. One event is
accepted every 66 cycles. Everything inside runs on a fixed schedule that starts at the slot boundary given by the
timing markers, so the output of an event leaves at a fixed cycle after that boundary, whatever the data.

This document is the reference for the reference model and the tests. Every width, rounding rule and tie-break that
changes what is seen at the ports is given here, once.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``N_REGIONS``
     - 6
     - 4 to 9
     - regions of the sector
   * - ``N_TRK``
     - 24
     - 16 to 32
     - tracks kept per region
   * - ``N_HAD``
     - 16
     - fixed
     - hadronic clusters kept per region
   * - ``N_EM``
     - 12
     - fixed
     - EM clusters kept per region
   * - ``N_MU``
     - 4
     - fixed
     - muons kept per region
   * - ``ORBIT_BX``
     - 3564
     - multiple of 6, at least 36
     - bunch crossings per orbit

``N_OUT`` is 64, ``N_REGION_CANDS`` is 32 and ``LINK_WINDOW`` is 16. ``LANES`` is ceil(``N_REGIONS`` / 6) and
``LANE_REGIONS`` is ceil(``N_REGIONS`` / ``LANES``). Test builds use a small ``ORBIT_BX`` (72) so that many orbits
fit in a short run.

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
     - 440 MHz clock, 11 cycles per bunch crossing
   * - ``rst_core``
     - in
     - 1
     - core reset (timing, links, datapath, commit engine, live banks, counters)
   * - ``rst_apb``
     - in
     - 1
     - APB reset (APB slave, shadow bank, expected CRC, interrupt mask)
   * - ``bx_marker``
     - in
     - 1
     - high for the first cycle of every bunch crossing
   * - ``orbit_marker``
     - in
     - 1
     - high for the first cycle of bunch crossing 0 of every orbit
   * - ``link_valid``
     - in
     - 5
     - word valid, one bit per link
   * - ``link_eoe``
     - in
     - 5
     - end of event, one bit per link
   * - ``link_data``
     - in
     - 5 x 64
     - link words
   * - ``out_valid``
     - out
     - 1
     - output word valid
   * - ``out_first``
     - out
     - 1
     - first word of a frame
   * - ``out_last``
     - out
     - 1
     - last word of a frame
   * - ``out_data``
     - out
     - 64
     - output word
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``pslverr``
     - out
     - 1
     - APB error
   * - ``irq``
     - out
     - 1
     - interrupt, high while any unmasked interrupt status bit is set

Links 0 and 1 carry tracks, link 2 hadronic clusters, link 3 EM clusters and link 4 muons.

Timing and the slot schedule
----------------------------

The timing unit counts cycles within a bunch crossing (0 to 10) and bunch crossings within an orbit (0 to
``ORBIT_BX`` - 1). After a core reset it is unlocked. It locks at the first cycle in which ``orbit_marker`` is high,
and that cycle becomes cycle 0 of bunch crossing 0. From then on the counters free-run. Only a core reset unlocks
them.

From the cycle after the locking cycle, a marker error is a cycle in which ``bx_marker`` differs from (cycle = 0), or
``orbit_marker`` differs from (cycle = 0 and bunch crossing = 0). A marker error is counted and flagged but never
moves the counters.

A slot starts at cycle 0 of every bunch crossing that is a multiple of 6. We call that cycle S. The first slot that is
processed starts 66 cycles after the locking cycle (bunch crossing 6). Every later slot start is processed. Slot
starts at bunch crossing 0 are orbit boundaries. A slot spans the 66 cycles S to S + 65. The local slot counter is 0
for the first processed slot and increments by one per slot, modulo 2^16.

.. list-table:: Event schedule, counted from S
   :header-rows: 1

   * - Event time
     - Cycle
   * - header window
     - S to S + 15
   * - deadline D (last possible object word)
     - S + 79
   * - first output word
     - D + ``OUT_OFFSET`` - 65
   * - last output word
     - D + ``OUT_OFFSET``

``OUT_OFFSET`` = 5 + 11 x (``LANE_REGIONS`` - 1) + 48 + 48 + 24 + 65. It is 245 for six regions, 234 for five and
nine, and 223 for four, seven and eight. Output frames of consecutive events are back to back. The latency from the deadline is the
same for every event. The latency from an event's actual last input word to its last output word is at most 360
cycles, because the last input word never comes after D.

Link frames
-----------

Object words
~~~~~~~~~~~~

Every object word has the same layout. Bits 63 to 60 of an object word must be 0, which is how an object is told
from a header.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - pT
     - unsigned, 0.25 GeV per count
   * - 25:16
     - eta
     - signed two's complement, 2 pi / 1024 per count
   * - 35:26
     - phi
     - unsigned, 2 pi / 1024 per count, wraps at 1024
   * - 45:36
     - z0
     - signed two's complement (tracks, ignored on other links)
   * - 49:46
     - quality
     - unsigned
   * - 63:50
     - reserved
     - ignored, bits 63 to 60 must be 0

Header word
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - count
     - number of object words that follow
   * - 31:8
     - reserved
     - ignored
   * - 43:32
     - BX
     - bunch crossing of the slot start
   * - 59:44
     - event ID
     - source event counter
   * - 63:60
     - type
     - 1 on links 0 and 1, 2 on link 2, 3 on link 3, 4 on link 4

A word is header-shaped when its type field equals the type code of its link.

Frames
~~~~~~

A link sends, per event, one header and then ``count`` object words in consecutive cycles, with ``link_eoe`` high on
the last word (on the header when ``count`` is 0). Up to 64 objects are taken per frame.

Each link is handled on its own, word by word, with ``link_valid`` high. Before the first processed slot starts
every word is ignored. While a frame is open every valid word is one of its objects, even a header-shaped one. A word
that arrives while no frame is open is examined as follows. Its slot is the slot whose span contains it.

1. A word that is not header-shaped is a stray. It is dropped, counted as one dropped object of its slot, and raises
   the misaligned flag of its slot. The next word is examined again.
2. A header-shaped word is accepted when it arrives inside its slot's header window, no header of this link was
   accepted or rejected earlier in that window, its BX field equals the bunch crossing of the slot start, and either
   the event ID is not learned yet or its event ID field equals the expected event ID of the slot. It opens an
   accepted frame.
3. Any other header-shaped word is rejected. It raises the misaligned flag of its slot and opens a rejected frame.
   The objects of a rejected frame are dropped and counted as dropped objects of that slot. Headers, accepted or
   rejected, are never counted as objects.

A frame with n = min(``count``, 64) belongs to the slot of its header, and D below is that slot's deadline. It closes
at the first of these:

* after its n-th object word;
* on an object word with ``link_eoe`` high, which is kept;
* in a cycle at or before D in which ``link_valid`` is low (no object is taken in that cycle);
* on the header itself when it has ``link_eoe`` high or n is 0;
* after cycle D.

The flags of an accepted frame are:

.. list-table::
   :header-rows: 1

   * - Flag
     - Raised when
   * - short
     - fewer than n objects were taken
   * - long
     - ``count`` is above 64, or ``link_eoe`` is low on the word that closed a frame of n objects (the header when n
       is 0)
   * - misaligned
     - no header was accepted on the link in the slot's window, a header was rejected in the slot, or a stray word
       arrived in the slot

Rejected frames raise only the misaligned flag. The objects of an accepted frame are kept in arrival order as
objects 0 to n' - 1 of the link for the event, where n' is the number of objects taken.

Expected event ID
~~~~~~~~~~~~~~~~~

A header is well-formed when it is header-shaped, arrives in its slot's window as the first header-shaped word of
the link in that window that no open frame takes as an object, and has the right BX field. At the end of each window
(S + 16) the unit looks for a majority ID, an event ID carried by the well-formed headers of at least three links.

* While the ID is not learned, it becomes learned when slot k has a majority ID m and slot k - 1 had the majority ID
  m - 1. The expected ID of slot k + 1 is then m + 1.
* While it is learned, the expected ID of slot k + 1 is that of slot k plus one. If four consecutive slots each have
  a majority ID that differs from their expected ID, and each of those majority IDs is one more than the one before,
  the expected ID of the next slot becomes the last majority ID plus one.

A slot with no majority ID, or with a majority ID equal to its expected ID, ends a run of differing slots, and a
relearn starts a new run. An event carries the learned state and the expected ID as they stood at its slot start, so
the event of the slot in which the ID is learned is still reported as not learned. All ID arithmetic is modulo 2^16.
A core reset forgets the ID. A single bad header therefore costs at most its own
link's data for one event.

Event contents
--------------

The input objects of an event are the objects of its accepted frames and its dropped objects. The objects of the
accepted frames are ordered canonically: object i of link l comes before object j of link m when i < j, or i = j and
l < m. Every tie-break below uses this canonical order.

Regions
~~~~~~~

Region r has core bounds eta_lo, eta_hi (signed) and phi_lo, phi_hi from the event's configuration bank, and all
regions share a halo of halo_eta and halo_phi counts. An object is in the core of r when eta_lo <= eta <= eta_hi and
((phi - phi_lo) mod 1024) <= ((phi_hi - phi_lo) mod 1024). It is in the extended region of r when
eta_lo - halo_eta <= eta <= eta_hi + halo_eta and ((phi - phi_lo + halo_phi) mod 1024) <=
((phi_hi - phi_lo) mod 1024) + 2 x halo_phi, with the right-hand side not wrapped.

An object's home is the lowest region whose core contains it. An object with no home is outside the sector and
counted. Every object, of every type, enters its home region as a home object and every other region whose extended
region contains it as a halo object, also across the phi wrap. An object outside the sector enters no region as a
home object, but it still enters as a halo object every region whose extended region contains it.

Each region keeps, per type, ``N_TRK`` tracks, ``N_HAD`` hadronic clusters, ``N_EM`` EM clusters and ``N_MU`` muons.
Home objects rank ahead of halo objects, then higher pT ranks first, and equal pT is ordered canonically, earlier
first. So a halo object only takes a place that the home objects of the region leave free. A home object that is not
kept is counted as a regionizer truncation of its region. A halo object that is not kept is not counted, because
its home region accounts for it. The kept entries of a type are numbered from 0 in this order. These numbers are the
object indices used below, so on a tie in the linking steps a home object wins over a halo object.

Distance
~~~~~~~~

For two objects, dEta = eta_a - eta_b and dPhi = ((phi_a - phi_b) mod 1024) read as a signed 10-bit number. Both
magnitudes saturate at 127, the largest cone the distance registers allow, and dR2 = |dEta|^2 + |dPhi|^2 (at most
32258). An object pair is inside a cone C when dR2 <= C. Cones are 14-bit configuration fields.

Vertex
~~~~~~

The vertex uses every track of the event's accepted frames, home or not. A track counts with weight min(pT,
vtx_pt_max) when pT >= vtx_pt_min and quality >= vtx_qual_min, and is skipped otherwise. Its bin is
(z0 + 512) >> 4, one of 64 bins of 16 counts. With W = max(vtx_window, 1), the window sum at b is the sum of bins b
to b + W - 1, for b from 0 to 64 - W. The peak is the largest window sum, the lowest b on ties, and the vertex z0 is
16 b + 8 W - 512. When every bin is zero the vertex is empty and its z0 is 0.

Linking
~~~~~~~

Every kept object of the region links, home and halo alike, with the rules below. All arg-min choices take the
smallest dR2 and, on ties, the lowest index.

1. Each muon m picks its best track among the tracks inside cone_mu.
2. Each track picked by one or more muons goes to the muon with the smallest dR2, lowest muon on ties. That muon and
   the track form a muon candidate with the track's pT, eta, phi and z0. A muon whose pick went to another muon, or
   that picked none, yields a muon candidate from its own pT, eta and phi, with z0 = 0.
3. Each EM cluster e picks its best track among the tracks inside cone_em. A pick of a track that a muon won is
   lost. A track picked by several EM clusters goes to the cluster with the smallest dR2, lowest cluster on ties.
4. For each EM cluster e that won track t, the excess is pT(e) - pT(t), signed. When the excess is above the EM
   threshold of e, e yields a photon with the excess as pT and t yields a charged hadron. Otherwise e and t form an
   electron with the track's pT, eta, phi and z0. An EM cluster that won no track yields a photon with its own pT.
5. Every other track (not won by a muon or an EM cluster) picks its best hadronic cluster inside cone_had, and
   yields a charged hadron with its own pT, eta, phi and z0.
6. For each hadronic cluster h picked by at least one track, sum is the total pT of those tracks and the excess is
   pT(h) - sum, signed. When the excess is above the hadronic threshold of h, h yields a neutral hadron with the
   excess as pT. Otherwise h is absorbed into the charged hadron of the lowest track that picked h. A cluster
   picked by no track yields a neutral hadron with its own pT.

The threshold of a cluster with pT p and eta e is res[16 x eta_bin + e_bin], from res_had or res_em, with eta_bin =
min(|e| >> 7, 3) and e_bin the position of the leading one of p (0 when p is 0). "Above" is strictly greater, so a
cluster exactly at threshold is absorbed. Photons and neutral hadrons take the cluster's eta and phi and z0 = 0.

The candidates of a region are kept in slots: slot t for the candidate of track t, slot ``N_TRK`` + h for the
neutral hadron of cluster h, slot ``N_TRK`` + ``N_HAD`` + e for the photon of EM cluster e, and slot ``N_TRK`` +
``N_HAD`` + ``N_EM`` + m for the unlinked muon m.

Every candidate has a position object, which gives its eta and phi: the track for charged hadrons, electrons and
muon candidates formed with a track, the cluster for photons and neutral hadrons, and the muon for a muon candidate
without a track. A candidate whose position object is a halo object is a halo candidate, which the sorter drops as a
duplicate of the candidate that the home region of that object emits. A position object outside the sector has no
home region, so its halo candidates are dropped with no duplicate anywhere. The objects that a candidate represents are
its position object and the object linked into it (the muon of a muon candidate formed with a track, the EM cluster
of an electron, the absorbed hadronic cluster of a charged hadron). Its object count is the number of those whose
home is its region, 0 to 2. So a home candidate never counts a halo object, and a halo candidate counts only the home
objects that it carries.

Pile-up weighting
~~~~~~~~~~~~~~~~~

Charged candidates are the charged hadrons, electrons and muon candidates formed with a track, halo ones included.
A charged candidate with |z0 - vertex z0| > dz_cut is removed. When it is not a halo candidate, its object count is
counted as pile-up removals of its region. The remaining charged candidates are vertex compatible. Muon candidates without a track are
neither charged nor neutral and pass unchanged.

Each photon and neutral hadron n gets alpha from the vertex-compatible charged candidates c with dR2(n, c) <= cone_pu.
The arithmetic below is exact and every shift is a floor. norm(x), for x >= 1 with leading one at position L,
gives a mantissa m in [512, 1023] and an exponent e: m = x >> (L - 9) and e = L - 9 when L >= 9, and m = x << (9 - L)
and e = L - 9 otherwise.

1. A candidate with pT 0 adds nothing. Otherwise (pm, pe) = norm(pT(c)) and (sm, se) = norm(pm x pm).
2. d = max(dR2, dr2_min, 1) and (dm, de) = norm(d). k = (dm >> 3) - 64 and r = RECIP[k].
3. prod = sm x r and sh = se + 2 pe - de - 3. The term is prod << sh when sh >= 0 and prod >> -sh otherwise.
4. acc is the sum of the terms, a value with 16 fraction bits.
5. When acc is 0, alpha = alpha_floor. Otherwise, with the leading one of acc at L, k2 is the 7 bits below the
   leading one (acc >> (L - 7) when L >= 7, acc << (7 - L) otherwise, then the low 7 bits), l2 = 4096 x (L - 16) +
   LOG2[k2], and alpha = (2839 x l2) >> 14. Alpha is signed with 10 fraction bits.
6. With diff = alpha - median of the region: w = 0 when diff <= 0. Otherwise x = (min(diff, 65535) x inv_rms) >> 12,
   idx = min(x >> 4, 255), and w = weight[idx].
7. The weighted pT is (pT x w) >> 8, saturated at 65535 (weights above 256 can raise it). A neutral whose weighted
   pT is 0 or below min_wpt is removed, and when it is not a halo candidate its object count is counted as pile-up
   removals. Otherwise its pT becomes the weighted pT.

RECIP[k] = round(65536 / (64 + k + 0.5)) and LOG2[k] = round(4096 log2(1 + (k + 0.5) / 128)), with halves rounded
to even. The weight table is configuration. Its default is round(256 erf(u / sqrt(2))) at u = (i + 0.5) / 64, which
is the chi-squared CDF of u^2 for one degree of freedom. Median is signed with 10 fraction bits and inv_rms unsigned
with 12 fraction bits, so idx steps by 1/64 of (alpha - median) / RMS.

Sorting
~~~~~~~

For each region, halo candidates are dropped, and the object count of every halo candidate, removed or not, is
counted as linked across a boundary. Removed candidates that are not halo candidates are dropped without being
counted again. The remaining candidates
are ordered by pT, descending, ties by lower slot, and the first 32 are kept. The objects represented by the others
are counted as region truncations of that region. The kept candidates of all regions are ordered by pT, descending,
ties by lower region and then lower slot, and the first 64 are output. The objects represented by the others are
counted as sector truncations of their region.

Object balance
~~~~~~~~~~~~~~

Every input object of an event is represented by exactly one output candidate of its home region or counted once,
as a dropped object, as outside the sector, as a regionizer truncation, as linked across a boundary, as a pile-up
removal, or as a region or sector truncation. The lost count in the first trailer word is the sum of those counts, so
the input objects equal the objects represented by the output candidates plus the lost count. An object is never
credited to a candidate of another region. A home object that is linked into a halo candidate (a home cluster
absorbed by a halo track, a home muon or EM cluster linked to a halo track) is counted as linked across a boundary,
whatever the neighbouring region outputs.

Boundary particles
~~~~~~~~~~~~~~~~~~

A particle whose objects have different home regions is linked in each region that holds them, and only the home
region of its position object outputs the candidate. For example, a track in the core of region 0 and its hadronic
cluster just inside region 1 give region 0 a charged hadron that absorbs the halo cluster, while region 1 links the
same pair with the track as a halo track and outputs nothing of it (the absorbed cluster is counted as linked across
a boundary). When the cluster leaves a neutral excess, region 1 outputs that neutral hadron and region 0 drops its
halo copy.

The two regions reach the same decision, and the particle is output exactly as it would be inside one region, when
all of these hold:

* every object of the particle lies within the halo of the other region, which the default halo (40 counts in eta
  and phi) ensures for every pair inside the largest default linking cone (cone_had, 1600, a radius of 40);
* no object of the particle is truncated in either region;
* no other object lies inside the linking cones around the particle's objects, so arbitration sees the same
  candidates in both regions;
* for a photon or neutral hadron of the particle, every charged candidate inside cone_pu around it is held by both
  regions. The default cone_pu (4096, a radius of 64) reaches past the default halo, so a charged track between 40
  and 64 counts away can weight the neutral in one region and not in the other.

Outside these conditions the two regions can link differently, and the particle's energy can appear twice or not at
all. The object balance stays exact in every case, because each object is accounted for in its home region alone.
At the eta edges of the sector the same rule applies to a pair whose track lies just outside the sector: the region
that holds the track as a halo object links it to the cluster inside the sector, so the cluster is counted as linked
across a boundary and nothing of the pair is output. With the cluster outside and the track inside, the track's home
region outputs the candidate and the cluster is counted as outside the sector.

Output frame
------------

Each processed slot produces one frame of 66 words, with ``out_valid`` high on each. Words 0 to 63 are the output
candidates in sorted order, followed by all-zero words where there are fewer than 64. Word 64 and word 65 are the
trailer. ``out_first`` is high on word 0 and ``out_last`` on word 65. ``out_valid`` is low between frames, and
``out_first``, ``out_last`` and ``out_data`` carry no meaning while it is low.

.. list-table:: Candidate word
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - pT (weighted for photons and neutral hadrons)
   * - 25:16
     - eta
   * - 35:26
     - phi
   * - 45:36
     - z0
   * - 48:46
     - type: 1 charged hadron, 2 electron, 3 muon, 4 photon, 5 neutral hadron
   * - 52:49
     - region
   * - 54:53
     - objects represented
   * - 63:55
     - 0

.. list-table:: First trailer word
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - event ID: the expected ID when learned, otherwise the local slot counter
   * - 27:16
     - BX of the slot start
   * - 35:28
     - configuration epoch
   * - 50:36
     - link flags, link l at bits 36 + 3l (short), 37 + 3l (long), 38 + 3l (misaligned)
   * - 51
     - timing error: a marker error in the slot's span
   * - 61:52
     - lost count, exact (an event never loses more than 1023 objects)
   * - 62
     - event ID learned
   * - 63
     - 0

The second trailer word holds, for each region r below ``N_REGIONS``, the sum of its regionizer, region and sector
truncations in bits 7r + 6 to 7r, saturated at 127. Other bits are 0.

Configuration
-------------

Every threshold, cone, region bound and table is held three times. Software writes the shadow bank. Two live banks,
A (0) and B (1), hold configurations for the datapath, and one of them is active. An event takes the active bank and
the epoch at its slot start, and every unit uses that bank for that event, so an event sees exactly one
configuration.

Configuration words
~~~~~~~~~~~~~~~~~~~

The shadow and live windows hold 256 words with this layout. Unused bits read as 0 and are ignored on writes.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Default
   * - 0
     - 7:0, 15:8
     - halo_eta, halo_phi
     - 40, 40
   * - 1
     - 13:0
     - cone_mu
     - 400
   * - 2
     - 13:0
     - cone_em
     - 256
   * - 3
     - 13:0
     - cone_had
     - 1600
   * - 4
     - 15:0, 31:16
     - vtx_pt_min, vtx_pt_max
     - 8, 400
   * - 5
     - 3:0, 7:4
     - vtx_qual_min, vtx_window
     - 1, 3
   * - 6
     - 9:0
     - dz_cut
     - 20
   * - 7
     - 13:0, 29:16
     - cone_pu, dr2_min
     - 4096, 16
   * - 8
     - 15:0
     - alpha_floor, signed, 10 fraction bits
     - -8.0
   * - 9
     - 15:0
     - min_wpt
     - 4
   * - 16 + 4r
     - 9:0, 25:16
     - eta_lo, eta_hi of region r
     - -256, 255
   * - 17 + 4r
     - 9:0, 25:16
     - phi_lo, phi_hi of region r
     - floor(1024 r / N), floor(1024 (r + 1) / N) - 1
   * - 18 + 4r
     - 15:0, 31:16
     - median (signed, 10 fraction bits), inv_rms (12 fraction bits) of region r
     - 4.0, 0.5
   * - 64 + j
     - 15:0, 31:16
     - res_had entries 2j and 2j + 1
     - (2^e_bin >> 1) + 16 + 4 eta_bin
   * - 96 + j
     - 15:0, 31:16
     - res_em entries 2j and 2j + 1
     - (2^e_bin >> 2) + 8 + 2 eta_bin
   * - 128 + j
     - 8:0, 24:16
     - weight entries 2j and 2j + 1
     - chi-squared table above

Region words exist for r from 0 to 8. Words of regions at or above ``N_REGIONS`` default to 0 and are unused. N in
the defaults is ``N_REGIONS``.

Commit
~~~~~~

1. Software writes the shadow bank and EXPECTED_CRC, then writes CTRL with COMMIT set. The commit is now pending and
   the shadow bank and EXPECTED_CRC are locked.
2. Drain. The engine waits until no event that carries the inactive bank is in flight. An event is in flight from its
   slot start to its last output word.
3. Copy. The engine copies the shadow words 0 to 255 into the inactive bank, one per cycle, and computes their CRC.
4. Orbit wait. At the first orbit boundary after the copy, a matching CRC flips the active bank and increments the
   epoch (modulo 256), and the event that starts at that boundary is the first to carry them. The COMMITS_APPLIED
   counter and IRQ_STATUS bit 0 are set. A CRC mismatch leaves the active bank and the epoch alone, sets STATUS
   bit 6, increments COMMITS_REJECTED and sets IRQ_STATUS bit 1. Either way the commit ends and the shadow bank
   unlocks. STATUS bit 6 is cleared by the next applied commit.

The CRC is the CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final XOR
0xFFFFFFFF) over the 1024 bytes of shadow words 0 to 255 as read back, each word least significant byte first. This
is zlib's crc32 of that byte string. LAST_CRC holds the result of the last copy.

Flips are therefore at least one orbit apart, the copy never writes a bank that an event in flight uses, and an
event never sees two configurations.

The phases have exact cycles. A COMMIT accepted in cycle t starts the drain in cycle t + 1. The in-flight count of a
bank rises in the cycle after the slot start of an event that takes it and falls in the cycle after the event's last
output word. The drain ends in the first cycle c >= t + 1 in which the count of the inactive bank is 0, and the words
are copied in cycles c + 1 to c + 256. The decision falls in the first cycle at or after c + 256 that is the cycle
before the slot start of an orbit boundary (S - 1). Before the lock no cycle is an S - 1, so the earliest decision is
in the cycle before the orbit boundary ``ORBIT_BX`` bunch crossings after the locking cycle (L + 11 ``ORBIT_BX`` - 1
for a lock in cycle L). LAST_CRC takes the CRC of the copy in the cycle after its last word.

Registers
---------

Every APB transfer takes exactly one wait state. We call the first cycle of the access phase (``psel`` and ``penable``
high) the decode cycle A and the second the completion cycle A + 1. In A ``pready`` is low and the slave decodes the
transfer: a read samples its register, a write takes effect at the end of A, and the error decision is made. In A + 1
``pready`` is high, and ``prdata`` and ``pslverr`` come from flops loaded at the end of A. ``prdata`` is 0 for a write
and for a read that returns ``pslverr``. Outside a completion cycle ``pready`` is low, and ``prdata`` is 0 and
``pslverr`` low, except in the first cycle of an APB reset, where they keep the response decided in the cycle before.
The next setup phase can start in A + 2 at the earliest, so access phases start at least three cycles apart. Reads
ignore ``pstrb``. A write changes only the bytes whose strobe is set. Unmapped and unaligned addresses return
``pslverr`` and read as 0. A read that returns ``pslverr`` reads as 0. IRQ_STATUS and IRQ_MASK writes never return
``pslverr``, and they act on bits 3:0 only when strobe 0 is set.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x44504601
   * - 0x004
     - BUILD0
     - RO
     - N_TRK (7:0), N_HAD (15:8), N_EM (23:16), N_MU (31:24)
   * - 0x008
     - BUILD1
     - RO
     - N_REGIONS (7:0), N_OUT (15:8), ORBIT_BX (27:16)
   * - 0x00C
     - CTRL
     - WO, reads 0
     - bit 0 COMMIT, bit 1 CLEAR_COUNTERS (each acts when written as 1 with strobe 0 set)
   * - 0x010
     - STATUS
     - RO
     - bit 0 locked, bit 1 event ID learned, bit 2 commit pending, bits 4:3 commit phase (0 idle, 1 drain, 2 copy,
       3 orbit wait), bit 5 active bank, bit 6 last commit rejected, bit 7 core in reset, bits 15:8 epoch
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
     - bit 0 commit applied, bit 1 commit rejected, bit 2 link error (an output event with any link flag), bit 3
       timing error (an output event with the timing flag)
   * - 0x024
     - IRQ_MASK
     - RW
     - interrupt enables, same bits
   * - 0x040
     - CNT_EVENTS
     - RO
     - output events
   * - 0x044
     - CNT_DROPS
     - RO
     - dropped objects
   * - 0x048
     - CNT_OUTSIDE
     - RO
     - objects outside the sector
   * - 0x04C
     - CNT_REGZ_TRUNC
     - RO
     - regionizer truncations
   * - 0x050
     - CNT_REGION_TRUNC
     - RO
     - region truncations
   * - 0x054
     - CNT_SECTOR_TRUNC
     - RO
     - sector truncations
   * - 0x058
     - CNT_PILEUP
     - RO
     - pile-up removals
   * - 0x05C
     - CNT_TIMING
     - RO
     - marker error cycles
   * - 0x060
     - CNT_APPLIED
     - RO
     - applied commits
   * - 0x064
     - CNT_REJECTED
     - RO
     - rejected commits
   * - 0x068 + 4l
     - CNT_LINK l
     - RO
     - output events with any flag on link l, l from 0 to 4
   * - 0x07C
     - CNT_BOUNDARY
     - RO
     - objects linked across a boundary
   * - 0x400 + 4i
     - SHADOW i
     - RW
     - shadow configuration word i
   * - 0x800 + 4i
     - LIVE i
     - RO
     - word i of the active live bank

Counters are 32 bits, saturate, and count when an event's last output word leaves (CNT_TIMING counts cycles and the
commit counters count commits). CLEAR_COUNTERS clears them all and leaves IRQ_STATUS alone. An increment in the same
cycle as CLEAR_COUNTERS is kept, so the counter restarts from that increment.

A read returns the register as it stands in its decode cycle, and a change in the completion cycle does not reach
it. A register that changes at the end of cycle t therefore reads its old value when the decode cycle is t and its
new value when the decode cycle is t + 1. The table gives t for the registers that change on their own.

.. list-table::
   :header-rows: 1

   * - Register
     - Changes at the end of
   * - STATUS bits 4:2
     - the COMMIT's decode cycle, the last drain cycle, the last copy cycle and the decision cycle S - 1
   * - STATUS bits 5, 6 and 15:8, LIVE i
     - the decision cycle S - 1 of the orbit boundary S at which a commit applies (bit 6 also when one is rejected)
   * - LAST_CRC
     - the last copy cycle
   * - CNT_APPLIED, CNT_REJECTED
     - the decision cycle S - 1
   * - CNT_TIMING
     - the cycle with the marker error
   * - event counters
     - the cycle of the event's last output word, D + ``OUT_OFFSET``

For example, at six regions the event of the slot that starts in cycle S sends its last word in cycle S + 324. A
read of CNT_EVENTS decoded in S + 324 completes in S + 325 and returns the old count, and one decoded in S + 325
returns the new count. Likewise a read of LIVE i decoded in S - 1 of the boundary at which a commit applies returns
the old bank's word, and one decoded in S returns the new one. ID, BUILD0, BUILD1 and CTRL are constant, and the
shadow bank, EXPECTED_CRC and IRQ_MASK change only at the end of the decode cycle of their own writes (and in an
APB reset). STATUS bit 0 reads 1 from the cycle after the locking cycle, and bit 1 from cycle
S + 19 of the slot in which the event ID is learned. Bit 7 reads 1 in exactly the cycles in which ``rst_core`` is
high, and bits 0 and 1 read 0 from the second cycle of a core reset.

These accesses complete with ``pslverr`` high and change nothing:

* a write to a read-only register or to the live window;
* a write to the shadow window or EXPECTED_CRC while a commit is pending;
* a COMMIT while a commit is pending or while ``rst_core`` is high;
* a CLEAR_COUNTERS while ``rst_core`` is high;
* a read of the live window or a counter while ``rst_core`` is high.

A CTRL write with both a rejected COMMIT and a CLEAR_COUNTERS does neither.

Interrupts
~~~~~~~~~~

An IRQ_STATUS bit is set at the end of the cycle given below. A read whose decode cycle is that cycle still returns
the old value, and a read decoded one cycle later returns the bit set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set at the end of
   * - 0 commit applied
     - cycle S - 1, where S is the orbit boundary at which the commit applies
   * - 1 commit rejected
     - cycle S - 1, where S is the orbit boundary at which the commit is rejected
   * - 2 link error
     - the cycle of the event's last output word, D + ``OUT_OFFSET``
   * - 3 timing error
     - the cycle of the event's last output word, D + ``OUT_OFFSET``

For example, at six regions the event of the slot that starts in cycle S sends its last word in cycle S + 324. When
it has a link flag, bit 2 is set at the end of that cycle and reads as 1 from cycle S + 325. A commit that applies at
the orbit boundary S sets bit 0 at the same edge that flips the active bank, so the first cycle with the bit set is S.

A write of 1 to an IRQ_STATUS bit clears it at the end of the write's decode cycle. When the decode cycle is the
cycle in which the bit is set, the set wins and the bit stays 1. A clear one cycle later clears it.

``irq`` is the OR of the IRQ_STATUS bits that IRQ_MASK enables, with no register after it. It is high from the
first cycle in which an enabled bit reads as 1, and low from the cycle after the decode cycle of the W1C write that
clears the last enabled bit. A change of IRQ_MASK acts on ``irq`` from the cycle after the decode cycle of its write,
which is its completion cycle.

A core reset clears IRQ_STATUS at the end of every cycle in which ``rst_core`` is high, and no bit is set in such a
cycle. An event whose last output word is in the first cycle of a core reset therefore sets nothing, while the bits
of an event whose last word was in the cycle before read as 1 for that one reset cycle. An APB reset clears IRQ_MASK
at the end of every cycle in which ``rst_apb`` is high and leaves IRQ_STATUS alone, so ``irq`` is low from the cycle
after the first cycle of an APB reset.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - COMMIT in the cycle of an orbit boundary, or the cycle before
     - the commit waits for its drain and copy, and applies at a later orbit boundary
   * - COMMIT while pending
     - ``pslverr``, the pending commit goes on
   * - shadow write while pending
     - ``pslverr``, the shadow bank is unchanged
   * - shadow read while pending
     - the locked value
   * - copy finishes in the cycle before an orbit boundary
     - the commit applies at that boundary
   * - IRQ_STATUS clear with its decode cycle in the cycle that sets the bit
     - the bit is set
   * - ``rst_apb`` in the decode cycle of a transfer
     - the transfer is held, see below
   * - ``rst_apb`` rising in the completion cycle of a transfer
     - the transfer does not complete and is decoded again, see below
   * - ``rst_core`` in the decode cycle of a transfer
     - the usual core-domain ``pslverr`` (live window, counters, COMMIT, CLEAR_COUNTERS)
   * - ``rst_core`` rising in the completion cycle of a transfer
     - the response decided in the decode cycle
   * - ``rst_core`` during drain, copy or orbit wait
     - the commit is aborted, see below
   * - ``rst_apb`` during drain, copy or orbit wait
     - the commit is aborted, see below
   * - ``rst_apb`` in the cycle of the apply or reject decision
     - the abort wins, so the bank does not flip, nothing is counted and no IRQ_STATUS bit is set

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does
   * - ``rst_core`` alone
     - Unlocks the timing, forgets the event ID, empties every pipeline, aborts a pending commit, returns both live
       banks to their defaults, makes bank A active with epoch 0, and clears the counters and IRQ_STATUS. Events in
       flight are lost (the output word due in the first reset cycle is still sent, and ``out_valid`` is low from the
       second cycle). The shadow bank, EXPECTED_CRC and IRQ_MASK keep their contents. Link words and markers are
       ignored while it is high. After it, the block relocks at the next orbit marker.
   * - ``rst_apb`` alone
     - Returns the shadow bank to its defaults, EXPECTED_CRC and IRQ_MASK to 0, and aborts a pending commit. The live
       banks, the epoch, the counters, IRQ_STATUS and the datapath are untouched. ``pready`` is low while it is
       high, and no transfer is decoded or completes.

The master holds a transfer until ``pready``, and an APB reset acts on a transfer in its wait state as follows.

* A transfer whose decode cycle falls in an APB reset is decoded in the first cycle after the reset and completes in
  the cycle after that.
* A transfer decoded in cycle A whose completion cycle A + 1 is the first cycle of an APB reset does not complete.
  Its write has already taken effect at the end of A, and the reset then clears what it clears. Because ``pready``
  stayed low, the slave decodes the transfer again in the first cycle after the reset and completes it one cycle
  later, with the response of that second decode. A write takes effect again, a read samples again, and a COMMIT is
  decided again (it starts a new commit, because the reset has aborted the first one, or returns ``pslverr`` if a
  commit is pending again by then).

For example, with ``rst_apb`` high in cycles 101 to 103, a shadow write decoded in cycle 100 writes the word at the
end of 100, the reset returns it to its default, and the write is decoded again in 104 and completes in 105 with the
word written. A read of EXPECTED_CRC decoded in 100 is decoded again in 104 and returns 0.

A core reset does not touch the APB response path. A transfer decoded while ``rst_core`` is high gets the core-domain
errors above, and a core reset that starts in the completion cycle leaves the response decided in the decode cycle.

An aborted commit leaves its partly written inactive bank unused. It is overwritten by the next copy. An aborted
commit changes neither COMMITS_REJECTED nor IRQ_STATUS, and it changes LAST_CRC only when it is aborted in its orbit
wait, after its copy has finished. A core reset clears LAST_CRC and STATUS bit 6, and
an APB reset leaves both alone.

The first cycle after either reset can be the decode cycle of an APB transfer whose setup phase was in the last reset
cycle, and it accepts a link word. A link word in that cycle is ignored after a core reset, because the block is not
locked.
