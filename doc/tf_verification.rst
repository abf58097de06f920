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
     - ``prdata`` of every read with an expected value, ``pslverr`` of every access, ``pready`` low in the first
       access cycle, no response outside an access phase, and every access starting in its cycle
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
   * - ``short_resets``
     - core resets of exactly one cycle inside a lane 0 frame, on its header and on its last word, then one in each of
       the 66 cycles of a slot whose stubs are arriving. Each relocks at the next orbit marker and traffic follows. Then
       APB resets of one cycle under traffic with an access in the first cycle after, in a completion cycle, in a decode
       cycle and in the copy of a commit
   * - ``commit_unlocked``
     - at the design's ``ORBIT_BX`` of 3564, a COMMIT accepted after the opening reset while no marker has come yet
       (the first comes in cycle 4,200). It drains and copies unlocked and applies at the first orbit boundary after
       the lock, one orbit after the locking cycle. STATUS, LAST_CRC, LIVE, the applied counter, IRQ_STATUS and the
       epoch of the frames are checked around the copy, the lock and the decision
   * - ``apb_timing``
     - as Dahlia-PF's ``apb_timing``: transfers three cycles apart, reads of every register class whose value changes
       in their decode or completion cycle, and each reset alone in a decode cycle, in a completion cycle and just
       before a decode, with the decode and completion cycles of each transfer checked on the model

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

Test builds use ``ORBIT_BX`` 72, apart from the default build of ``commit_unlocked``, which runs at the design's 3564
(the optional last column of ``dv/tf/tf_tests.txt``).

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

Formal proofs
-------------

``make formal`` runs the track finder's SymbiYosys jobs with Dahlia-PF's, and then the eqy proof of mutant M29
(Mutant table, Track finder table). Each job proves one unit alone, at a small build where the unit has build parameters,
with its inputs limited to what the unit in front of it can produce. The expected values come from tracking logic in the formal wrapper: a copy of
the candidate bits with the last candidate sent, the age of every event since its first stub or its first fit
result, and one tracked FIFO word with the count of words ahead of it. Each wrapper also asserts invariants that tie
the unit's registers to this reference, so that k-induction closes at a short depth, and a failed invariant fails
the job like any other assertion. Every job below is a full proof.

.. list-table:: Track finder formal jobs
   :header-rows: 1

   * - Job
     - Unit
     - Property
     - Size
     - Engine
     - Depth
     - Time
   * - ``tf_readout``
     - ``dpf_tf_readout``, lane 0
     - every candidate is the lowest candidate bit after the one sent before it in walk order (columns outward from
       q/pT = 0, rows ascending), candidates leave from ``start`` without a gap until 64 have left or none is left,
       the column select is the emitted column, and the candidate count takes every candidate bit at ``init``
     - 4 columns of 32 rows (``N_QPT`` 8, ``N_PHI`` 32), so up to 128 candidates and 64 truncated
     - smtbmc yices
     - k-induction, 3
     - 12 s (56 s)
   * - ``tf_readout_up``
     - ``dpf_tf_readout``, lane 1
     - as ``tf_readout``, walking up from column ``HALF``
     - as ``tf_readout``
     - smtbmc yices
     - k-induction, 3
     - 13 s (27 s)
   * - ``tf_hough_count``
     - ``dpf_tf_hough_count`` as the readout uses it
     - the count of set bits and the tag of every sample leave exactly ``LAT`` cycles later
     - 128 bits, 11-bit count, ``LAT`` 5
     - smtbmc boolector
     - k-induction, 7
     - 2 s (8 s)
   * - ``tf_hough_lifetime``
     - ``dpf_tf_front`` with its Hough columns and slot schedule
     - no write or clear of a column buffer from its event's threshold cycle (S + 87) to the end of its readout
       (S + 152), no change of ``min_layers`` while the column still recomputes that buffer's candidate bits, the
       readout reads the locked buffer, and every write and clear lands in the buffer of its own event
     - ``N_QPT`` 8, ``N_PHI`` 16, ``N_STUBS`` 16
     - smtbmc yices
     - k-induction, 3
     - 66 s (122 s)
   * - ``tf_output``
     - ``dpf_tf_output``
     - the FIFO entry of a tracked word is not written again before the word leaves and is read exactly once, for
       the track word that leaves when every word written before it has left. The occupancy from the enables never
       passes 67 and is never read empty, and the kept, rejected and duplicate counts are those of the event's
       result window.
     - full size (128 entries, 64 results per event)
     - smtbmc yices
     - k-induction, 3
     - 11 s (16 s)
   * - ``tf_mutant_M08``
     - ``dpf_tf_readout``
     - mutant M08 equivalent to the design
     - default
     - smtbmc
     - k-induction, 3
     - 12 s (19 s)
   * - ``tf_mutant_M29``
     - ``dpf_tf_format``
     - mutant M29 equivalent to the design
     - default
     - eqy, abc pdr per partition
     - full
     - 347 s (517 s)

Times are the processor time of each job, with the wall-clock time in parentheses, from ``make formal``'s runner
(``scripts/run_formal.sh`` with the job names) on the shared build machine while synthesis runs loaded it several
times over. The SymbiYosys jobs of the track finder take about two minutes of processor time together, and with
M29 the track finder adds about eight minutes to ``make formal``.

The jobs assume the following of their environment. Each assumption is asserted by the checker of the unit that
produces it, or proved by another job.

.. list-table::
   :header-rows: 1

   * - Job
     - Assumption
     - Where it is checked
   * - ``tf_readout``
     - ``init`` pulses at least a slot (66 cycles) apart
     - ``a_event_spacing`` of the Hough checker
   * - ``tf_readout``
     - the candidate bits of the read buffer are final at ``init`` and hold while the lane walks, and a column is
       non-empty exactly when one of its rows is a candidate
     - ``tf_hough_lifetime``, and ``a_rows_held`` and ``a_nonempty`` of the readout checker
   * - ``tf_hough_lifetime``
     - ``lanes.first`` at least a slot apart, and stubs only in the 64 cycles from ``lanes.first``
     - the event builder checker
   * - ``tf_hough_lifetime``
     - none on the stub words or the configuration, and the stub arithmetic is cut, so every column may fill any
       row for any stub in the cycles its valid bit allows
     - nothing to check
   * - ``tf_output``
     - track starts at least a slot apart, results only from a start without a gap, at most 64, each with one outcome
     - the fit lane checker
   * - ``tf_output``
     - the frame start exactly 69 cycles after the track start
     - ``a_frame_on_time`` of the status checker and ``a_header_on_time`` of the output checker

A few points are proved less directly than the table may suggest. The cell arrays of the Hough columns drop out of
``tf_hough_lifetime``. A buffer's candidate bits are recomputed in every cycle in which the column's registered
buffer select points at it, from its cells and ``min_layers``, so the job proves that neither of these changes
during the lock, and ``a_rows_stable`` checks the bits themselves in every test. The output FIFO is a plain array
(``dpf_ram_1r1w``), so ``tf_output`` follows the tracked word's entry and its read rather than its data, and
``a_word_order`` compares the data in every test. ``tf_output`` bounds no word's wait. Its invariants read every
event's words in that event's own frame, and ``a_word_leaves`` checks the bound of 71 cycles from the write in every
test.

The candidate balance is formed in two places. The readout counts its candidates and sends the first min(candidates, 64)
of them (``tf_readout`` and ``tf_hough_count``), the front counts the rest as truncated, and the output lane counts
every fit result of the window as exactly one of kept, rejected or duplicate (``tf_output``). The fit lane between them turns
each candidate into one result ``FIT_LAT`` cycles later, which its checker asserts, and the front's truncation count
is checked against the candidates by ``a_truncated`` of the status checker. Neither of these two is proved formally.

The same properties are written as concurrent SVA in the bound checkers, so that every top-level test checks them
at its own build.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker assertions
   * - readout order, each candidate once, at most 64, count
     - ``a_walk_next``, ``a_walk_complete``, ``a_count_value``, ``a_rows_held`` and ``a_nonempty`` in the readout
       checker, beside ``a_order``, ``a_limit`` and ``a_balance``
   * - Hough buffer lifetime
     - ``a_read_locked`` and ``a_rows_stable`` in the Hough checker, beside ``a_lifetime``
   * - output FIFO
     - ``a_word_order`` and ``a_word_leaves`` in the output checker, beside ``a_fifo_peak`` and the bounds
   * - candidate balance
     - ``a_lane_counts`` and ``a_lane_balance`` in the output checker, beside ``a_balance`` of the readout and
       status checkers

Coverage
--------

``make coverage`` builds ``dpf_tf_top`` once at the default build (``N_QPT`` 16, ``N_PHI`` 32, ``N_STUBS`` 64,
``ORBIT_BX`` 72) with Verilator line and branch coverage and the cover points of ``dv/coverage/tf_cover.sv``, runs
every scenario that ``dv/tf/tf_tests.txt`` lists at that build, and merges the results. This runs after Dahlia-PF's
coverage, in ``build/coverage/tf``, and ``scripts/run_tf_coverage.sh`` runs it alone. The target is 90 % of lines and
branches together over every file of ``rtl/dpf_tf.f``, and every cover point must be hit. The run also fails on a
failing scenario, a missing coverage file or an exclusion that matches no point.

The units shared with Dahlia-PF (timing, link receiver, event builder, deskew FIFO, CRC, commit engine, APB register
file and RAM) count in the figures of both blocks, each time from that block's own runs only, so a line that only
Dahlia-PF's scenarios reach is a miss here. The report gives the track finder's own units and the shared units as
subtotals as well.

Two scenarios of the list are there for coverage. ``stub_overrun`` sends frames of 65 stubs on each link in turn, with
headers counting 65 and 64, and checks that the model keeps 64 stubs, drops one and flags the frame long. At ``N_STUBS``
64 a link stops at 64 objects anyway, so a stub past the limit is always one past the 64th object of a frame, and the
front's own drop of IDs from ``N_STUBS`` up is not elaborated. It then sends late headers whose rejected frames of 64
stubs run past the deadline and checks that the model drops the 59 stubs up to the deadline in their own event and the 5
after it as strays of the next. ``config_limits`` commits min_layers 3 and 7 and then a kr of 0xFFFF, written one byte
at a time, and checks that the model finds three-layer cells and candidates under the first two and saturated bending
terms under the third.

Exclusions are listed in ``dv/coverage/tf_exclusions.txt``:

.. list-table::
   :header-rows: 1

   * - Point
     - Reason
   * - ``dpf_apb_regs.sv`` line 77
     - counter saturation needs 2^32 counts
   * - ``dpf_commit_engine.sv`` line 111
     - the default arm of the phase case, because the four phases fill the 2-bit code

Each cover point below must be hit in at least one cycle of the merged runs. The points of the link receiver, the
fill terms and the fit lane are bound into every instance and count once.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Case
   * - ``c_cell_overflow``
     - an event with a cell overflow (a third stub on one layer of a cell)
   * - ``c_stub_past_limit``
     - a stub word after the 64th object of a frame, dropped
   * - ``c_stub_off_array``
     - a column that takes a stub but fills no row, because the stub's rows are outside 0 to ``N_PHI`` - 1
   * - ``c_rows_cut_at_bottom``, ``c_rows_cut_at_top``
     - a column whose two rows are -1 and 0, or ``N_PHI`` - 1 and ``N_PHI``, so only the row inside is filled
   * - ``c_column_below_zero``, ``c_column_above_zero``
     - a candidate in column ``HALF`` - 1 or ``HALF``, next to q/pT = 0
   * - ``c_column_first``, ``c_column_last``
     - a candidate in column 0 or ``N_QPT`` - 1
   * - ``c_fit_four_layers``, ``c_fit_five_layers``, ``c_fit_six_layers``
     - a fit whose hit pattern has four, five or six layers
   * - ``c_residual_tie``
     - two stubs of a layer with equal \|rr\| and different rr
   * - ``c_chi2_at_cut``, ``c_z0_at_cut``
     - chi2 equal to chi2_cut, \|z0\| equal to z0_max
   * - ``c_duplicate_removed``
     - an event with a duplicate
   * - ``c_truncated_lane0``, ``c_truncated_lane1``
     - a lane with more than 64 candidates
   * - ``c_link_short``, ``c_link_long``, ``c_link_misaligned``
     - each link flag raised
   * - ``c_link_stray``, ``c_link_wrong_bx``, ``c_link_wrong_id``
     - a non-header word with no frame open, a header in its window with the wrong BX, and a well-formed header with
       the wrong ID once the ID is learned
   * - ``c_bad_crc_in_flight``
     - a commit rejected for its CRC that was accepted while events of the active bank were in flight
   * - ``c_core_reset_in_traffic``, ``c_apb_reset_in_traffic``
     - ``rst_core`` alone or ``rst_apb`` alone while events are in flight

.. list-table:: Measured coverage of the default build over 31 scenarios (``make coverage``)
   :header-rows: 1

   * - Measure
     - Hit
     - Result
   * - lines
     - 289 of 289
     - 100.0 %
   * - branches
     - 372 of 382
     - 97.4 %
   * - lines and branches
     - 661 of 671
     - 98.5 %
   * - own units, lines and branches
     - 421 of 430
     - 97.9 %
   * - shared units, lines and branches
     - 240 of 241
     - 99.6 %
   * - cover points
     - 27 of 27
     - all hit

Nine of the ten branches left are the saturating arms of the ``sat16`` functions in the fill terms and the three
fit stages and the out-of-range arm of the stub store read. Verilator 5.052 never counts an ``if`` arm whose body is a
``return``, even when it runs (a small function that clamps its input gave 0 for the clamping arm on 15 clamped
calls), so these arms are shown as missed whatever the stimulus. The fill's bending term does saturate under
``config_limits``. The last one is the out-of-range counter read of the APB register file, which the address decode
never lets through.

Gate-level checks
-----------------

``make gl BLOCK=tf`` runs Dahlia-PF's two gate-level checks, with the same runner, on the netlist that
``make synth UNIT=tf_top`` writes for the default build. The first is the ``full_occupancy`` scenario with the
top-level testbench and the model's expected events, run at an ``ORBIT_BX`` of 3564 because the netlist has no
parameters. Every cell is replaced by its Liberty function, and each unit under the top becomes a protected library.
The front is too large for one library, so its own cells are built with the top, and the stub store, each Hough
column, edge unit and readout lane become libraries of their own. The output FIFOs are the platform's register file
macro, which is simulated with a model that registers the read data on the read clock, as the RTL's array does. In
Icarus the model also makes a word unknown when its write enable or address is unknown.

The second check starts the netlist from X in Icarus with the platform's cell models, holds both resets for 8 cycles
and checks ``out_valid``, ``out_eoe``, ``status_valid``, ``pready``, ``pslverr`` and ``irq`` for 400 cycles with
idle inputs. It then starts the bunch crossing and orbit markers and checks the same outputs for 400 more cycles,
in which empty events pass through every unit and their headers and event statuses leave. Any X or Z on one of them
fails the check.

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
