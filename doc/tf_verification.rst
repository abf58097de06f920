Track finder verification plan
==============================

The track finder is checked at its ports against the bit-exact reference model in ``dv/tf/model/tf_model.py``. The
model replays the same cycle-level stimulus as the testbench (stub words, markers, resets and APB accesses) and
predicts every output word with its cycle, every event status, every APB read and error, and the level of ``irq`` in
every cycle. Expected values come from the model only. The testbench never looks inside the design.

Top-level testbench
-------------------

``dv/tf/tb`` is a module-based testbench around ``dpf_tf_top``. A player drives the resets, the timing markers, the
six stub links and the APB master from ``NAME.stim``. The player, its link and APB models, the clock and the irq
expectation are shared with Dahlia-PF's testbench in ``dv/tb``. Parameters set the link count (six), the address
width (13 bits) and the APB line offset, because the track finder's lines give the access phase and Dahlia-PF's the
setup phase.

The scoreboard reads ``NAME.exp`` and compares in every cycle from the first one after the opening reset to the end
of the run:

.. list-table::
   :header-rows: 1

   * - Item
     - Check
   * - output words
     - header at exactly S + 199 and track j at S + 200 + j on each link, every bit, with ``out_eoe``
   * - idle links
     - ``out_valid`` high in a cycle without an expected word is an error, as is an expected word that is missing
   * - event status
     - every field, in the cycle of the header, and ``status_valid`` low in every other cycle
   * - APB
     - ``prdata`` of every read with an expected value, ``pslverr`` of every access
   * - ``irq``
     - the level in every cycle
   * - latency
     - from the event's last input word to its last output word, at most 263 cycles, with minimum and maximum printed

An independent monitor checks what the specification fixes without the model: the framing of both links (one header,
then exactly count tracks in consecutive cycles, ``out_eoe`` on the last word only), the header type and zero bits,
that every header comes with ``status_valid``, that the header repeats the status tag and the OR of the link flags,
that the header count equals the lane's tracks, and the balance of every lane (candidates = truncated + rejected +
duplicates + tracks, with truncated = max(0, candidates - 64)). A frame cut by a core reset is dropped quietly.

A watchdog ends a run that passes its last cycle by 2,000 cycles. Every run ends with ``N passed, M failed`` and exits
non-zero on any error. All runs use random initial state (``+verilator+rand+reset+2``), Verilator assertions and the
design's bound checkers (``rtl/dpf_tf_chk.f``).

Scenarios
---------

``dv/tf/model/tf_gen.py`` writes each scenario through the model and then checks, on the model's own results, that
the scenario reached what it was written for. A generator that misses its target fails, so a scenario cannot pass
quietly without covering its case.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What it covers
   * - ``full_occupancy``
     - 24 back-to-back events with 64 stubs on every link, reset configuration
   * - ``full_tracks``
     - a commit that turns off the duplicate removal and both cuts, then back-to-back events with 64 stubs per link
       and 64 kept tracks on each lane in at least 20 events
   * - ``empty``
     - count-0 headers, silent links and slots, a few stubs on a single link
   * - ``single_tracks``
     - one track per event under the software configuration, with at least 80 % found
   * - ``pileup``
     - hard tracks and pile-up with noise stubs under the software configuration
   * - ``dense_jets``
     - a jet of one charge that takes its lane past 64 candidates, with a high-pT track of the same charge in the
       column next to x = 0 that is kept, for each charge
   * - ``edges``
     - track lines exactly through row edges and column edges (x = 0 and the outer edges), one count off, lines
       leaving the array, stubs at the phi, z, r and bend limits
   * - ``cell_three``
     - three and four stubs of one layer in one cell, so cell overflows
   * - ``residual_ties``
     - two stubs of a layer at equal |rr| on both sides of the cell centre line
   * - ``cell_edge_fit``
     - fits that land exactly on the lower or upper edge of their own cell in x or in phi
   * - ``cuts_exact``
     - chi2 and |z0| exactly at chi2_cut and z0_max, then the same events with both cuts one lower
   * - ``link_errors``
     - short, long and misaligned frames (gaps, early and missing eoe, count above 64, strays, wrong BX and ID,
       missing, late and second headers), rotating over the six links
   * - ``id_learning``
     - no majority, three links agreeing (no majority for the track finder), four of six, learning, a jump with its
       relearn after four slots, a single slot off and a broken run
   * - ``marker_errors``
     - missing, extra and misplaced markers, the timing flag, CNT_TIMING and IRQ_STATUS bit 3
   * - ``commits_a`` to ``commits_h``
     - 200 commits in eight runs of 25 (about one in ten with a bad CRC), each changing the sector phi and chi2_cut
       under steady traffic, so every event is compared with the model under its own epoch and a mixed event cannot
       match
   * - ``commit_bad_crc``
     - a COMMIT with a wrong CRC written while four events are in flight, then a good one
   * - ``commit_races``
     - COMMIT and shadow writes while pending, COMMIT in the orbit boundary cycle and the one before, W1C in the
       cycle that sets the bit, byte strobes on IRQ_MASK
   * - ``commit_phases``
     - copies ending at S - 2, S - 1 and S of an orbit boundary, drains after a flip, APB resets at the end of a copy,
       in the orbit wait and in the decision cycle, with reads around every phase change
   * - ``register_edges``
     - reads of STATUS, LIVE, LAST_CRC and the counters around two locks, the cycles S + 15 to S + 23 of two learns,
       counter increments, CLEAR_COUNTERS, a flip, and the first, second and last cycle of two core resets and the
       cycle after each
   * - ``resets``
     - each reset alone and both together in traffic, an APB access and a link word in the first cycle after each,
       and a commit aborted by each reset

Builds
------

``dv/tf/run_tf.sh N_QPT N_PHI N_STUBS [SCENARIO...]`` makes one Verilator build per size and runs the scenarios
against it. ``dv/tf/tf_tests.txt`` lists the scenarios per build, and ``make test`` runs them in the same job pool as
Dahlia-PF's tests, each build once with its scenarios as soon as it is built.

.. list-table::
   :header-rows: 1

   * - Build (N_QPT, N_PHI, N_STUBS)
     - Scenarios
   * - 16, 32, 64 (default)
     - all
   * - 8, 32, 64 and 32, 32, 64
     - full_occupancy, full_tracks, single_tracks, pileup, dense_jets, edges
   * - 16, 16, 64 and 16, 64, 64
     - full_occupancy, single_tracks, pileup, dense_jets, edges
   * - 16, 32, 16
     - the above with full_tracks and link_errors

Test builds use ``ORBIT_BX`` 72.

Chain test
----------

``dv/tf/chain/run_chain.sh`` connects the track finder's output links to the track links (0 and 1) of Dahlia-PF at
the default builds. Dahlia-PF's markers run 18 BX (198 cycles) behind the track finder's, so a track finder header
at S + 199 arrives at S' + 1 of the Dahlia-PF slot with the same BX. Links 2 to 4 carry count-0 frames with the same
BX and event ID. The traffic is physics and pile-up events, then events with 64 tracks on each link.

Dahlia-PF's model predicts its output from the frames that the track finder's model predicts, and the testbench
compares the words actually sent with those frames in every cycle. On top of both blocks' own scoreboards, every
Dahlia-PF frame must have no flag on links 0 and 1, and its represented objects plus lost count must equal the
tracks that the track finder sent in that event. The generator also refuses traffic that Dahlia-PF's model would
flag.

Unit benches and mutants
------------------------

The Hough fill and readout (``dv/tf/unit/front``) and the fit lane (``dv/tf/unit/fit``) have benches of their own,
because they hold most of the arithmetic and ordering of the block. Each drives its unit through its interfaces and
compares every candidate, count or fit result with the pure functions of the same reference model. Both run in
``make test`` at two builds each.

``mutants/tf_table.csv`` holds 30 one-line faults drawn once across the units, half in control logic, each with the
test that must catch it, and ``make mutants`` runs them on copies of the RTL. Rows that survive are proved equivalent
(``mutants/tf_proved.txt``) or waived with a reason (``mutants/tf_waivers.csv``).

Design review tests
-------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
   * - T1
     - the status port and lane balance on every event of every test (monitor and scoreboard), and ``tf_chain``
       for Dahlia-PF's acceptance of the track frames
   * - T2
     - ``tf_accuracy``, fit accuracy per field over generated pile-up and jet events
   * - T3
     - ``tf_full_tracks_q16_p32_s64``, 64 kept tracks per lane in every event, back to back, with the output FIFO
       checker bound
   * - T4
     - ``tf_dense_jets_q16_p32_s64``, dense jets of each charge with a high-pT track next to x = 0
   * - T5
     - the build at N_STUBS 16, ``tf_build_q16_p32_s16`` and its scenarios
