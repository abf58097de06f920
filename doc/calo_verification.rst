Calorimeter trigger verification plan
=====================================

The calorimeter trigger is checked at its ports against the bit-exact reference model in ``dv/calo/model``. The
model replays the same cycle-level stimulus as the testbench (tower words, markers, resets and APB accesses) and
predicts each output word with its cycle, each event status, each APB read and error, and the level of ``irq`` in
every cycle. Expected values come from the model only, and the testbench does not look inside the design. Inside the
design, bound checkers assert the fixed schedule and the contracts between the units on all events of all tests.

Reference model
---------------

The event algorithm is ``dv/calo/model/calo_algo.py``. It takes one event's raw ECAL and HCAL grid and its decoded
configuration bank, and returns the cluster words, the jets, the HT and ET words and the counts of the event status.
It was written from the Calorimeter trigger interface specification alone, and we kept its structure far from the
RTL's so that the two are unlikely to share a mistake:

* It evaluates a whole event at once. There is no row stream, window, pass, queue or lane, and each event is built
  from its delivered words, so a row of another event has no way into a sum.
* Window and strip sums come from summed-area tables over a grid padded with seven zero towers on each side. A
  position outside the grid therefore reads as zero energy without saturation, with no special case.
* The seed test compares the tower with the largest earlier and the largest later tower of its window in raster
  order, rather than tower by tower.
* The halo EM clusters that cover the hadronic residual come from a second EM pass over columns 4 to 9 + ``N_CORE``.
* The kept jets are put in order by a sort on (-pT, row, column), not an insertion list, and the sums are formed
  directly from the kept jets and the core towers rather than column by column.

The COS and SIN tables are computed in the model from their definition in double precision. A self-test compares
them with the generated package ``rtl/dpf_calo_tables_pkg.sv``, which is the only RTL file the model reads.

``dv/calo/model/calo_model.py`` places the algorithm on the port-level timeline that the calorimeter trigger shares
with the track finder (``dv/common/block_model.py``), whose register file and commit steps are Dahlia-PF's
(``dv/common/regfile_model.py``). The timeline covers the timing lock and marker errors, the link rules with their
flags and dropped words, the event ID learned from three of the four links, the commit with its CRC, drain and flip,
the registers and counters, and the interrupt. For each processed slot the model collects the object words that the
event builder delivers on the four links, builds the grid (a word that is not delivered reads as three zero towers)
and evaluates it under the bank that the slot took at its start.

Before an event is written out, ``check_result`` confirms the balance, the seed bounds, the frame lengths and that no
object word has a header-shaped type field. A model fault of that kind stops the generator instead of reaching the
expected file. The expected file ``NAME.exp`` holds the headers (H), the words with their ``out_eoe`` (K), the event
status (S), the slot start with the event's last input word (Q), the ``irq`` levels (I) and the event count (E). Words
of a frame cut by a core reset are left out.

Event generator
---------------

``dv/calo/model/calo_gen.py --test NAME`` writes ``NAME.stim`` and ``NAME.exp`` for one scenario and build. The seed
is the CRC-32 of the test name with its build, so a run of a build always repeats. Each scenario first writes its
traffic through the model and then checks, on the model's results, that it reached what it was written for. A
generator that misses its target fails, so a scenario cannot pass quietly without covering its case. All APB reads in
the stimulus must also carry an expected value from the model. The expected file starts with the most objects of each
kind seen in one event and the bounds of the build.

Most scenarios use hand-placed towers, because a corner case is easier to hit that way. The physics scenarios and the
accuracy runs use ``dv/calo/model/calo_physics.py``, which deposits generated particles and pile-up on the whole ring
of ``N_ETA`` x 64 towers, in GeV, and cuts the sector's grid out of it at its ``sector_tower``. Raw values are
floor(2 E) clipped at 1023, and a scenario can force the raw value of a tower (saturated or hot towers).

.. list-table::
   :header-rows: 1

   * - Particle
     - Deposit
   * - electron, photon
     - EM shower with a resolution of 3 % / sqrt(E) and 0.5 % in quadrature, 0.5 % of it leaking into the HCAL. An
       electron first loses a bremsstrahlung fraction (mean 0.12, at most 0.5), which lands along its bend in phi.
   * - charged pion, neutral hadron
     - starts in the ECAL with probability 0.6 (0.45 for a neutral) and then leaves 10 % to 70 % of its Et there. The
       HCAL part is scaled by a non-compensating response of 1 - 0.45 E^-0.15 and smeared by 1 / sqrt(E). A charged
       pion that does not start early leaves a MIP of 0.25 GeV in the ECAL.
   * - jet
     - 2 + 2.5 ln(Et) fragments with gamma-distributed shares, spread around the axis with a profile of 0.05 rad up to
       0.4 rad. 30 % of the fragments are EM. Of the others, two thirds are charged pions (dropped below 0.735 GeV)
       and one third neutral hadrons.

A shower sits in the tower under its axis and leaks 0.5 exp(-d / s) across the nearer border in eta and in phi,
where d is the distance to the border in towers. The scale s is 0.1 for EM showers, 0.2 for the ECAL part of a hadron
and 0.3 in the HCAL, so a deposit covers one to four towers.

Pile-up defaults to 200 interactions per event (Poisson), with 5.5 charged hadrons, 4.5 photons and 0.8 neutral
hadrons per interaction and unit of eta, summed per tower. Charged hadrons below 0.735 GeV of pT curl up before the
barrel and are dropped. Gaussian noise of 0.15 GeV (ECAL) and 0.25 GeV (HCAL) is added to each tower. Scenarios in
which the level is not the point use 20 to 100 interactions.

Dense events put electrons or charged pions on every third core tower, or narrow jets (profile 0.01 rad) on every
fifth, at tower centres. Under the software configuration with ``jet_thr`` 0 and pile-up 200 they give 33 EM
clusters, 33 hadronic clusters and 14 jet seeds (12 sent, 2 truncated) at the default build, and 12 EM clusters at
``N_ETA`` 16 and ``N_CORE`` 4, which a self-test confirms. The top-level ``dense_clusters`` and ``dense_jets``
scenarios place their lattices by hand instead, so that all events reach the bound under the reset configuration.

The software configuration (``software_words`` in ``calo_algo.py``) is what the physics scenarios commit. It has
tower thresholds of 1 GeV, ``hoe_max`` 32 and ``iso_max`` 96, and a jet calibration by \|eta\| bin and Et bin.

Model self-tests
----------------

``python3 -m unittest discover -s dv/calo/model -p 'test_calo_*.py'`` runs the model's self-tests, 77 of them in about
3 s. ``test_calo_model.py`` checks the algorithm on small hand-made grids with hand-worked results. It covers the
configuration words and CRC, the tower word layout, thresholds, masks and saturation, seed ties in each direction,
seeds next to the halo, H/E and isolation at their limits, the residual and its cover, position shifts, jet strips,
calibration bin edges, the sorter, the rounding of the sums and the generator. ``test_calo_block.py`` checks the
block model, from the header cycle at ``OUT_DELAY`` 142, 199 and 240 and the status packing to link flags and dropped
words, the header window and deadline, ID learning, commit phases to the cycle, register errors and strobes, counters
and core resets. It also generates ``dense_jets``, ``link_errors`` and ``dense_clusters`` at the smallest build (16,
4, 4, 142) and reads the expected files back to check the frame rules and the balance of each event from the text
alone.

Ring self-test
~~~~~~~~~~~~~~

``RingSelfTest`` in ``test_calo_model.py`` holds a second, much plainer model that evaluates the whole ring of 64
towers with the phi wrap, with nothing in common with the sector model but the configuration object. For each event
it runs the sector model on all 64 / ``N_CORE`` sectors of the ring and requires that, together, the sectors give the
whole ring's EM clusters, kept jets, jet seed count and core column sums. No object may be found by two sectors. The
hadronic clusters are compared sector by sector, including those next to an EM cluster of the neighbouring sector,
which is the case that the cover by halo EM clusters is there for.

Each build runs 12 events that alternate between physics with pile-up 200 and grids drawn from a few small values,
so that equal towers are common. A third of them use the reset configuration and the others the software one. Up to
six towers are saturated and 2 % of the ring is masked. The test runs at ``N_CORE`` 8 and 4 with ``N_ETA`` 32 and 16,
and needs more than 50 EM clusters, 50 hadronic clusters and 10 jets compared per build. Two further cases put a
cluster on tower 63 with an equal tower on tower 0.

Top-level testbench
-------------------

``dv/calo/tb`` is a module-based testbench around ``dpf_calo_top``. A player drives the resets, the timing markers,
the four tower links and the APB master from ``NAME.stim``. The player, its link and APB models, the clock and the irq
expectation are shared with Dahlia-PF's and the track finder's testbenches in ``dv/tb``, where the frame monitor and
frame expectation used here also live. The stimulus lines give the access phase of an APB transfer, as the track
finder's do. The testbench refuses a stimulus whose ``N_ETA``, ``N_CORE``, ``N_JETS`` or ``OUT_DELAY`` differs from its
own parameters.

The scoreboard reads ``NAME.exp`` and compares in every cycle from the opening core reset to the end of the run:

.. list-table::
   :header-rows: 1

   * - Item
     - Check
   * - output words
     - the three headers at S + ``OUT_DELAY`` and word j at S + ``OUT_DELAY`` + 1 + j on each link, every bit, with
       ``out_eoe``
   * - idle links
     - ``out_valid`` high in a cycle without an expected word is an error, as is an expected word that is missing
   * - event status
     - every field, in the cycle of the headers, and ``status_valid`` low in all other cycles
   * - APB
     - ``prdata`` of each read with an expected value, ``pslverr`` of each access, ``pready`` low in the first access
       cycle, no response outside an access phase, and each access starting in its cycle
   * - ``irq``
     - the level in every cycle from cycle 1
   * - latency
     - from the event's last input word to its last output word, at most 300 cycles when that word came at or after
       S, with the minimum and maximum printed

When it loads, the scoreboard also checks the expected file itself. Each S line must have an H line on all three links
whose count is the status count, the words of a frame must follow the header without a gap, and each event must have
its Q line.

An independent monitor checks what the specification fixes without the model:

* The framing of all three links. A frame is one header and then count words in consecutive cycles, with ``out_eoe``
  on the last word only. No unknown value may appear on ``out_valid``, ``out_eoe``, ``status_valid`` or ``irq``, on a
  valid word or on a valid status.
* The header type (2, 3 and 6) and bits 31 to 21 at zero. The count is at most the build's cluster bound (33 at the
  default) on a cluster link and from 2 to ``N_JETS`` + 2 on the jet link. ``status_valid`` must come with the headers
  and not without them.
* The header against the status. Each header repeats the status tag (epoch, not-learned bit, BX, event ID, timing
  flag), the OR of the status link flags and the status count (``had_sent``, ``em_sent`` and ``jets_sent`` + 2).
* Cluster words. The reserved bits and z0 are zero, the H/E bit is set on the EM link, quality bits 0 and 1 are clear
  on the hadronic link, and the saturation bit is set when and only when pT is 0xFFFF. Eta and phi lie at a tower
  centre or 4 counts off it, the row lies inside the grid, and rows do not fall along a frame.
* Jet and sums words. A jet lies at a tower centre with the edge bit of its row, a saturated jet has pT 0xFFFF, and
  pT does not rise along the frame. The sums words have bits 63 to 60 at zero.
* The status counts. The jet balance holds (``jets_found`` = ``jets_below`` + ``jets_sent`` + ``jets_truncated``),
  ``jets_sent`` is at most ``N_JETS``, truncation comes only with ``N_JETS`` jets sent, and the seeds and the masked
  and saturated towers stay within the bounds of the grid.

A frame cut by a core reset is dropped quietly, and the count of cut frames is printed. A watchdog ends a run that
passes its last cycle by 2,000 cycles. Each run ends with ``N passed, M failed`` and exits non-zero on any error, and a
run that checked no event and no APB access fails as well. All runs use random initial state
(``+verilator+rand+reset+2``), Verilator assertions and the design's bound checkers (``rtl/dpf_calo_chk.f``).

Scenarios
---------

Physics scenarios commit the software configuration at their start. The others run under the reset configuration
unless their description says otherwise. "All five" in the last column means all builds of the next section.

.. list-table::
   :header-rows: 1
   :widths: 18 64 18

   * - Scenario
     - What it covers
     - Builds
   * - ``full_grids``
     - 24 back-to-back events whose four links send all 64 words, with all grid towers nonzero, 1 % of the ECAL
       values saturated and random bits in the fields that the grid ignores. No flag and no dropped word.
     - all five
   * - ``empty``
     - count-0 frames, silent links, grids of zeros, frames of one to four zero words with one link silent, and
       events with half of the links empty. No object and zero sums.
     - default
   * - ``single_electrons``
     - one electron or photon per event (4 to 150 GeV, no pile-up), with header offsets that move through the header
       window. At least 80 % found within one tower.
     - default
   * - ``single_jets``
     - one jet per event (30 to 300 GeV, no pile-up). At least 70 % of the events keep a jet within two towers.
     - default
   * - ``pileup``
     - pile-up of 200 interactions with up to four hard particles. EM and hadronic clusters, jet seeds and jets below
       ``jet_thr`` over the run, and ET in each event.
     - all five
   * - ``dense_clusters``
     - back-to-back events with electrons and a hadronic core on every third core tower, so that each event has the
       bound of EM and of hadronic clusters (33 of each at the default)
     - all five
   * - ``dense_jets``
     - back-to-back events with jets on every fifth core tower, so that each event has the bound of jet seeds (14 at
       the default). In every second event all jets are kept, so the sorter truncates wherever the bound is above
       ``N_JETS``, and the other events must give jets below ``jet_thr``.
     - all five
   * - ``ties``
     - equal towers side by side in a row and in a column, equal towers on a diagonal, equal neighbours on both sides
       of a seed, and identical jets far apart. At least four pairs of jets with equal pT in raster order, and four
       clusters with equal neighbours in eta.
     - default
   * - ``core_edges``
     - showers on the first and last core columns with halo towers next to them, some of them larger. Clusters on both
       edge columns, and a core tower that a larger halo tower keeps from seeding.
     - default
   * - ``halo_jet``
     - jets on the core edges whose windows and strips reach into the halo, with a jet of the next sector in the far
       strip. At least 24 edge jets with energy in the halo beside them, a nonzero outer strip, and nonzero pile-up
       estimate and subtracted Et.
     - default
   * - ``phi_wrap``
     - ``sector_tower`` 3, 64 - ``N_CORE`` / 2 and 62 in turn, with a jet on tower 63 and electrons on both sides of
       the wrap and on the core edges. All grids cross tower 0, clusters appear on both core edges, and on both sides
       of the wrap when the core crosses it.
     - all five
   * - ``eta_edges``
     - clusters and jets on rows 0, 1, ``N_ETA`` - 2 and ``N_ETA`` - 1 and on the rows where the jet edge bit changes
       (6, 7, ``N_ETA`` - 8 and ``N_ETA`` - 7), all of which must be reached
     - all five
   * - ``event_boundary``
     - back-to-back events with large deposits on rows ``N_ETA`` - 1, ``N_ETA`` - 2 and ``N_ETA`` - 4 and on rows 0, 1
       and 3. Jet seeds in both groups of rows in each event, and an EM cluster on row 0 or ``N_ETA`` - 1 in at least
       half of them.
     - default
   * - ``shape_limits``
     - single-tower EM seeds with H/E or isolation at its limit or one count past it, under the reset limits, then
       ``hoe_max`` 41 and ``iso_max`` 77, then ``hoe_max`` 0 and ``iso_max`` 255. Each of the four cases at least six
       times.
     - default
   * - ``thresholds_exact``
     - ``em_seed_thr``, ``had_seed_thr``, ``ecal_thr`` and ``hcal_thr``, ``jet_seed_thr``, ``jet_thr``, ``ht_min`` and
       an ``et_edge`` each met and one count short, under the reset configuration and under one with other thresholds,
       edges out of order and a calibration factor per bin. Each case both ways under both configurations.
     - default
   * - ``below_pileup``
     - jets whose raw Et is below, equal to or one count above their pile-up estimate, built from three strips of small
       towers and a fourth, larger one. Subtracted Et as planned and no jet kept, each case at least four times.
     - default
   * - ``close_showers``
     - pairs of EM and of hadronic showers two and three towers apart in eta, in phi or diagonally. Two seeds at three
       towers and one at two, for both kinds and both distances.
     - default
   * - ``jet_spacing``
     - 48 events of jet-like deposits four and five towers apart in eta, in phi and on both diagonals, in the core
       and across each core edge, with unequal and exactly equal Et, and rows of three five towers apart whose middle
       deposit is smaller than or equal to the outer two. At four towers only the larger deposit seeds a jet, or the
       earlier one in raster order on a tie, and at five both do. A halo deposit never seeds but can block a core
       deposit four towers away. Every placement that fits the build at least once, each one with exactly its
       planned seeds, and 90 % of those seeds sent as jets.
     - default, ``N_CORE`` 4
   * - ``hoe_fail``
     - hadrons whose EM seed fails H/E and becomes a hadronic cluster of the whole 3 x 3 Et, in every second event next
       to an electron three columns away whose 3 x 3 lies in the hadron's 5 x 5. ``em_failed`` counts them.
     - default
   * - ``saturated_masked``
     - a committed mask of 12 grid towers, some of them saturated, and saturated towers in an EM seed, in a jet
       window, in a jet strip only and in the halo. The masked count in each event, a saturated EM cluster and jet at
       pT 0xFFFF, a jet with saturation in its strips only that is not flagged, and the ET flag.
     - default
   * - ``link_errors``
     - one error per slot in the middle of a full frame, rotating over the four links (gap, early and missing eoe,
       counts too high and too low, stray word, wrong BX and ID, missing frame, late and second header), with clean
       slots between. The flag on that link only, short, long and misaligned all raised, and dropped words.
     - default, d142
   * - ``silent_link``
     - each link silent for three events in turn, then two links at once. Misaligned on the silent links only, their
       towers at zero, and the ID still learned.
     - default
   * - ``id_learning``
     - no majority, two links agreeing, three of four, learning, a jump of the source with its relearn, a single slot
       off, and runs that must not relearn. The ID is learned at the planned slot.
     - default
   * - ``marker_errors``
     - missing, extra and misplaced markers in and between events and at an orbit boundary, with IRQ_STATUS bit 3 and
       CNT_TIMING. At least five events with the timing flag.
     - default
   * - ``commits_a`` to ``commits_h``
     - 200 commits in eight runs of 25, two or three per run with a bad CRC, each changing several fields at once
       (``sector_tower``, mask rows, thresholds and calibration entries, sometimes the shape limits, the Et edges and
       the HT selection) under steady traffic. Each event is compared with the model under the epoch it carries, so
       a mixed event cannot match.
     - default
   * - ``commit_bad_crc``
     - a COMMIT with a wrong CRC while four events are in flight, then a good one, with STATUS, LAST_CRC, IRQ_STATUS,
       the rejected counter and LIVE read around them
     - default
   * - ``commit_races``
     - COMMIT, shadow, EXPECTED_CRC and byte-strobe writes while pending, COMMITs in the first cycles after a flip and
       one in the decision cycle of the last, and COMMIT and CLEAR_COUNTERS during a core reset
     - default
   * - ``resets``
     - ``rst_core``, ``rst_apb`` and both, alone and in traffic, each followed by an APB access and a link word in the
       first cycle after it, and a commit aborted by each reset. An event lost to a core reset, no aborted commit
       decided, and each first access decoded in its cycle.
     - default, d142
   * - ``short_resets``
     - core resets of exactly one cycle inside the EM frame of an event with 33 EM clusters, on its header and on its
       last word, then one in each of the 66 cycles of a slot whose towers are arriving. Each relocks at the next
       orbit marker and traffic follows. Then APB resets of one cycle under traffic with an access in the first cycle
       after, in a completion cycle, in a decode cycle and in the copy of a commit. Every event in flight at a core
       reset is lost and irq falls in the cycle after it.
     - default
   * - ``commit_unlocked``
     - a COMMIT accepted after the opening reset while no marker has come yet (the first comes in cycle 4,200). It
       drains and copies unlocked and applies at the first orbit boundary after the lock, one orbit after the locking
       cycle, with STATUS, LAST_CRC, LIVE, the applied counter, IRQ_STATUS and the epoch of the frames checked around
       the copy, the lock and the decision.
     - default, ``ORBIT_BX`` 3564
   * - ``apb_timing``
     - as the other blocks' ``apb_timing``: transfers three cycles apart, reads of each register class whose value
       changes in their decode or completion cycle, and each reset in a decode cycle, in a completion cycle and just
       before a decode
     - default
   * - ``register_edges``
     - all registers and configuration words, unused and unaligned addresses, byte strobes, writes to read-only
       registers, all-ones shadow writes that read back their field masks, an APB reset that restores the defaults,
       and the counters before and after CLEAR_COUNTERS
     - default

Builds
------

``dv/calo/run_calo.sh N_ETA N_CORE N_JETS OUT_DELAY [SCENARIO...]`` makes one Verilator build per size and runs the
scenarios against it. ``dv/calo/calo_tests.txt`` lists the scenarios per build, and ``make test`` runs them in the same
job pool as the other blocks' tests, each build once with its scenarios as soon as it is built. Test builds use
``ORBIT_BX`` 72, apart from the default build of ``commit_unlocked``, which runs at the design's 3564 (the optional
last column of the list).

.. list-table::
   :header-rows: 1

   * - Build (N_ETA, N_CORE, N_JETS, OUT_DELAY)
     - Scenarios
   * - 32, 8, 12, 199 (default)
     - all 38 at ``ORBIT_BX`` 72, and ``commit_unlocked`` at 3564
   * - 16, 8, 12, 199 and 32, 4, 12, 199 and 32, 8, 4, 199
     - ``full_grids``, ``dense_clusters``, ``dense_jets``, ``eta_edges``, ``phi_wrap`` and ``pileup``
   * - 32, 8, 12, 142 (d142)
     - the same six with ``link_errors`` and ``resets``

The 32, 4, 12, 199 build also runs ``jet_spacing``.

The cluster bound is 18 at ``N_ETA`` 16 and 22 at ``N_CORE`` 4, and the jet seed bound is 8 and 7. Both jet bounds are
below ``N_JETS`` 12, so ``dense_jets`` makes the sorter truncate only at the default build (2 jets), at d142 (2 jets)
and at ``N_JETS`` 4 (10 jets).

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 32 20 48

   * - Case
     - Scenario
     - How it is reached
   * - equal neighbours around a seed in each direction
     - ``ties``
     - Equal towers beside each other in phi and in eta, on both diagonals and on both sides of a seed are placed,
       and those beside each other and on the diagonals tie the jet seeds as well. The generator confirms only the
       equal eta neighbours of EM clusters and the jet sorter ties. The other directions rest on the scoreboard's
       comparison of the words, and the model self-test checks the seed rule in each direction.
   * - a seed in the first or last core column
     - ``core_edges``, ``phi_wrap``
     - clusters required on both edge columns
   * - a jet decided by a halo tower
     - ``halo_jet``
     - Halo energy enters the window, the strips and the pile-up estimate of edge jets. A jet seed that a larger halo
       tower suppresses is not confirmed by any top-level check (``core_edges`` confirms it for EM clusters only). It
       is checked in the model self-test only.
   * - the halo across the phi wrap
     - ``phi_wrap``
     - three ``sector_tower`` values whose grids cross tower 0, at all five builds, and the ring self-test
   * - both eta edges
     - ``eta_edges``
     - rows 0 and ``N_ETA`` - 1 and the rows where the edge bit changes, at all five builds
   * - large deposits on both sides of an event boundary
     - ``event_boundary``
     - jet seeds on the last and first rows of back-to-back events, in each event
   * - two showers two and three towers apart
     - ``close_showers``
     - EM and hadronic pairs, one seed at two towers and two at three
   * - two jet seeds four and five towers apart
     - ``jet_spacing``
     - one seed at four towers, by Et or by the tie order, and two at five, in the core and across each core edge
   * - H/E and isolation exactly at their limits
     - ``shape_limits``
     - at the limit and one count past it, under three pairs of limits
   * - a hadron whose EM seed fails H/E
     - ``hoe_fail``
     - the whole 3 x 3 Et in the hadronic cluster, and the particle test for pions
   * - seed and jet thresholds and a calibration bin edge exactly met
     - ``thresholds_exact``
     - met and one count short, under two configurations
   * - raw Et below the pile-up estimate
     - ``below_pileup``
     - below, equal and one count above
   * - 33 clusters of each kind
     - ``dense_clusters``
     - all events at the bound, back to back, at all five builds, and in the dense events of the chain test
   * - 14 jets
     - ``dense_jets``
     - all events at the bound, with truncation in every second one
   * - saturated and masked towers
     - ``saturated_masked``, ``full_grids``
     - saturation in windows, strips and the halo, and masked towers with saturated values
   * - a bad-CRC commit with events in flight
     - ``commit_bad_crc``, ``commits_a`` to ``commits_h``
     - four events in flight at the rejected COMMIT, and 16 to 24 rejected commits under traffic
   * - a link error in mid-event
     - ``link_errors``
     - each error kind in the middle of a full frame on each link, at the default and at d142
   * - each reset alone, in mid-traffic, with an access in the first cycle after it
     - ``resets``, ``apb_timing``, ``commit_races``
     - Each reset alone and both together while events are in flight, with an access and a link word in the first
       cycle after it. ``apb_timing`` adds each reset in a decode or completion cycle and just before a decode, and
       ``commit_races`` adds COMMIT and CLEAR_COUNTERS during a core reset.

Chain and particle tests
------------------------

``dv/calo/chain/run_chain.sh chain`` connects the calorimeter trigger and the track finder to Dahlia-PF at their
default builds (``ORBIT_BX`` 72), with all bound checkers of the three designs. The hadronic link goes to Dahlia-PF's
link 2, the EM link to link 3 and the track finder's links to links 0 and 1. A bus-functional model plays muons on
link 4, and the jet link is left open. Dahlia-PF's markers run 18 BX (198 cycles) behind both blocks, so a header at
S + 199 arrives at S' + 1 of the Dahlia-PF slot with the same BX.

The calorimeter trigger first commits its software configuration and the track finder loose cuts. The traffic is
physics and pile-up events, then six dense events with 33 clusters of each kind and 64 tracks on each track link,
which the generator requires. Dahlia-PF's model predicts its output from the frames that both blocks' models predict,
and the testbench checks in every cycle that the words actually sent are those frames. On top of each block's own
monitor and scoreboard, each Dahlia-PF frame must have no link flag, and its represented objects plus its lost count
must equal the objects that reached its links in that slot. Each of the five links must carry objects. The generator
also requires that both blocks tag each slot with the same BX and event ID and that Dahlia-PF's model flags no link.

``run_chain.sh particles`` checks the energy flow behind finding CT2 of the Calorimeter trigger design review. Each
event holds one particle (a pion, an electron or a photon, 12 of each, 20 to 50 GeV) in the sector core, away from
the eta edges and without pile-up. Its track is played on Dahlia-PF's link 0 in place of the track finder's output.
Dahlia-PF runs with a flat pile-up weighting, so that each neutral keeps its linker pT. A particle is drawn again until
it is unambiguous:

* A pion must start in the ECAL (at least 8 % of its Et there), and its 3 x 3 HCAL must be at least 1.5 times the
  H/E limit of its ECAL, so that its EM seed fails.
* An electron's or a photon's 3 x 3 HCAL must be at most half the H/E limit of its ECAL.
* The calorimeter deposit of a pion or an electron may exceed its track pT by at most half of Dahlia-PF's linker
  threshold for it.

Dahlia-PF's output must then hold one candidate of the particle's type (charged hadron, electron or photon) with the
expected pT, no other charged candidate, and no other neutral above the linker's threshold.

Accuracy
--------

``python3 dv/calo/model/calo_accuracy.py`` measures the fixed-point model on generated events at the default build
under the software configuration and pile-up 200, and exits non-zero when a target is missed. It runs in ``make
test``.

The sums are compared with ``dv/calo/model/calo_float.py``, which forms HT, MHT, ET and MET with NumPy in floating
point from the same towers and the same kept jets, with exact cos and sin and no rounding or saturation. The
comparison therefore isolates the arithmetic of the sums. A sum is within tolerance when it is within 1 % of the
reference or 2 counts (1 GeV), whichever is larger. The sums use 600 events with up to five jets, two electrons and
four pions anywhere in the ring.

An electron (10 to 100 GeV, anywhere in eta, in the sector core in phi) is found when one EM cluster, and only one,
is seeded within one tower of its axis with its H/E and isolation bits set. A jet (40 to 200 GeV, \|eta\| below 1.2) is
found when a kept jet is seeded within one tower of its axis. When the axis tower is on a core edge, the neighbouring
sector is evaluated too, because a seed in the halo belongs to that sector.

.. list-table:: Accuracy from ``python3 dv/calo/model/calo_accuracy.py`` (seed 1)
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - each of HT, MHT x, MHT y, ET, MET x and MET y within tolerance
     - at least 99 % of 600 events
     - 100 % for each, worst error 0.57 counts (MET x)
   * - all six sums of an event within tolerance
     - at least 99 %
     - 100 %
   * - electron efficiency, 2,000 electrons
     - at least 99 %
     - 100 % (100 % from 10, 20 and 40 GeV)
   * - electron position within 16 counts of the axis
     - none
     - 100 %
   * - jet efficiency, 1,500 jets
     - at least 95 %
     - 95.47 % (92.9 % from 40 GeV, 95.6 % from 60 GeV, 96.8 % from 100 GeV)
   * - jet position within 16 counts of the axis
     - none
     - 83.2 %
   * - jet pT over true Et
     - none
     - median 0.989, 16 % to 84 % from 0.847 to 1.125

The run takes about 19 s. Note that the jet efficiency meets its target by less than half a point, and that jets
from 40 to 60 GeV are found in 92.9 % of cases.

Bound checkers
--------------

``rtl/dpf_calo_chk.f`` binds five checkers of the calorimeter trigger's own units, beside the checkers of the shared
timing unit, link receivers, event builder and APB register file. They run in all top-level, chain and particle tests
at each test's build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Checker (bound into)
     - Assertions
   * - ``dpf_calo_towers_chk`` (``dpf_calo_towers``)
     - Row slots come every two cycles without a pause through slot 32, in order, with the next event's slot 0 two
       cycles after slot 32 (``a_slot_spacing``, ``a_slot_stream``, ``a_slot_order``, ``a_event_follows``,
       ``a_slot_range``). The parity changes at slot 0 only and the bank stays fixed within an event
       (``a_event_parity``, ``a_event_bank``). Only grid rows are live and other slots are empty (``a_live``,
       ``a_empty_slot``). No tower past column C and no masked tower is nonzero (``a_outside_columns``,
       ``a_masked_towers``). The masked and saturated counts equal a recount from the rows and masks and arrive in the
       cycle after slot 32 (``a_counts``, ``a_counts_cycle``).
   * - ``dpf_calo_cluster_chk`` (``dpf_calo_clusters``)
     - The window shifts at most every other cycle, by one row, and holds otherwise (``a_shift_spacing``,
       ``a_window_shift``, ``a_window_hold``). Rows of another event and empty slots read as zero in the five rows of
       each finder (``a_em_foreign_row``, ``a_had_foreign_row``). The hadronic finder's history lines up with the
       window, and its residuals equal a recomputation from the window and the sent EM seeds of the same event
       (``a_history_row``, ``a_residual``). Each queue has room for its pushes and holds at most two entries
       (``a_queue_room``, ``a_queue_peak``), and words pushed after an event's done belong to the next event
       (``a_word_event``, ``a_done_event``). Each finder gives one done per event, in a cycle without a word, by
       S + 140, with the count of its words (``a_done_alone``, ``a_done_expected``, ``a_done_missing``,
       ``a_done_deadline``, ``a_done_count``), and the hadronic side reports no failed seeds (``a_had_failed``). Sent
       seeds of a kind are at least three towers from the last four sent, in raster order and inside the grid
       (``a_seed_spacing``, ``a_raster_order``, ``a_seed_row``).
   * - ``dpf_calo_jet_chk`` (``dpf_calo_jets``)
     - The window shifts at most every other cycle, the kept rows are the window's rows of five cycles before, and the
       rows of an event share its parity and bank (``a_shift_spacing``, ``a_kept_rows``, ``a_event_rows``). A lane
       result takes no row of another event and uses one bank (``a_lane_one_event``, ``a_lane_bank``). Jet seeds are
       at least five towers from the seeds of the same row and the four rows before, and appear on grid rows only
       (``a_seed_spacing``). The sorter list stays in descending pT (``a_list_sorted``), and no jet arrives in the
       event end cycle (``a_end_alone``). The payload comes once per event, within ``N_JETS`` + 8 cycles of its end, in
       descending pT, with ``jets_sent`` + 2 words and the jet balance (``a_one_end``, ``a_one_done``,
       ``a_done_in_time``, ``a_words_in_event``, ``a_payload_sorted``, ``a_word_count``, ``a_balance``).
   * - ``dpf_calo_output_chk`` (each ``dpf_calo_out_lane``)
     - The FIFO takes one entry per word and does not overflow, underflow or write the entry being read
       (``a_write_is_word``, ``a_fifo_no_overflow``, ``a_fifo_no_underflow``, ``a_fifo_bound``,
       ``a_fifo_no_collision``). The count queue of four entries has an entry at each frame start, holding the event's
       word count, and those words are in the FIFO (``a_queue_room``, ``a_queue_entry_at_frame``, ``a_queue_count``,
       ``a_words_in_fifo``, ``a_count_bound``). The header follows the frame start with the lane's type, zero reserved
       bits and the queued count (``a_header_after_start``, ``a_header_type``, ``a_header_reserved``,
       ``a_header_count``). Frames are contiguous with ``out_eoe`` on the last word, and ``out_data`` is zero between
       them (``a_frame_contiguous``, ``a_no_extra_word``, ``a_eoe_on_last``, ``a_eoe_valid``, ``a_quiet_between``). A
       shadow copy of the FIFO checks that words leave in the order written, none lost or repeated (``a_word_order``,
       ``a_shadow_bound``).
   * - ``dpf_calo_config_chk`` (``dpf_calo_top``)
     - Each slot start gives one event status at S + ``OUT_DELAY``, not later, with the bank and epoch of its slot
       start (``a_status_on_time``, ``a_status_not_late``, ``a_event_bank``, ``a_event_epoch``). At most
       ``OUT_DELAY`` / 66 + 1 events are in flight (``a_in_flight_bound``). The tower counts and the EM, hadronic and
       jet results each come once per started event, by S + 140, and are held when the status leaves
       (``a_result_of_started_event``, ``a_result_on_time``, ``a_result_at_frame``, ``a_result_room``). All three
       headers leave with the status and carry its counts, its tag and the OR of its link flags
       (``a_header_at_status``, ``a_header_count``, ``a_header_tag``, ``a_header_flags``). The jet balance holds and
       ``jets_sent`` is the smaller of the kept jets and ``N_JETS`` (``a_jet_balance``, ``a_jets_sent``).

Design review tests
-------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
   * - CT1
     - ``dense_clusters`` at all five builds, with ``a_queue_peak`` and ``a_queue_room`` of the cluster checker and the
       balance checked on each event
   * - CT2
     - ``hoe_fail``, and ``run_chain.sh particles``
   * - CT3
     - the ring self-test at ``N_CORE`` 8 and 4, and top-level builds at both
   * - CT4
     - ``close_showers``, ``dense_clusters`` and ``a_seed_spacing`` of the cluster checker

Not yet covered
---------------

The following has not been done for the calorimeter trigger:

* Coverage. There is no coverage build, no cover point file and no exclusion list for this block, so there is no
  line, branch or cover point figure.
* Formal proofs. No SymbiYosys or eqy job covers a unit of this block, and the bound checkers run in simulation only.
* Unit benches. There is no bench below the top level.
* Layout and gate-level checks. ``make pnr`` lays out none of this block's own units, and ``make gl`` takes Dahlia-PF
  or the track finder only. ``syn/config.mk`` lists the whole block for ``make synth``, but this plan gives no
  synthesis result.

Within the top-level tests, most corner cases run at the default build only, and a jet seed suppressed by a halo tower
is confirmed in the model self-test only.
