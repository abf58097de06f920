Verification plan
=================

The block has one transaction-level reference model, ``dv/model/dpf_model.py``, written from the interface
specification. It replays the same cycle-level stimulus as the testbench (link words, markers, resets and APB
accesses) and produces every expected output frame bit exactly. Around a commit it writes one expected frame per
configuration epoch that the event may carry, and the scoreboard takes the one named by the epoch in the received
trailer, so every event is compared with the model run under exactly one configuration. On every event it predicts,
the model also follows each accepted object by link and index to exactly one fate (an output candidate of its home
region, or one counted cause) and stops with an error when any object has none or two.

Top-level testbench
-------------------

``dv/tb`` is a module-based testbench. Bus-functional models drive the five links, the timing markers and the APB
master from a stimulus file, and the output monitor collects frames. For every frame the scoreboard checks:

* all 66 words against the model;
* that the last word arrives exactly ``OUT_OFFSET`` cycles after the event's deadline;
* that it arrives at most 360 cycles after the event's last input word;
* the object balance, from the objects-represented fields and the lost count;
* that the epoch only steps up by one, only at bunch crossing 0, and restarts at 0 after a core reset.

At the end every expected frame must have arrived exactly once. All runs use random initial state
(``--x-initial unique`` with ``+verilator+rand+reset+2``) and the bound checkers in ``rtl/chk``.

.. list-table:: Scenarios of ``dv/model/gen.py``
   :header-rows: 1

   * - Scenario
     - What it covers
     - Builds run by ``make test``
   * - ``full_occupancy``
     - 56 back-to-back events with 64 objects on all five links
     - every build
   * - ``pileup``
     - vertex and pile-up tracks, neutrals near region edges and across the phi wrap, a region with more than 32
       candidates after the z0 cut
     - every build
   * - ``halo_wrap``
     - tracks and clusters straddling region boundaries, the eta edges and the phi wrap
     - every build
   * - ``empty``
     - count-0 headers, slots without headers, mixed silent and empty links
     - default
   * - ``ties``
     - equal dR2 for EM clusters, muons and hadronic clusters, equal pT in truncation and sorting
     - default, 16 and 32 tracks
   * - ``em_pileup``
     - hard photons and electrons with a soft track in the EM cone, from pile-up or from the vertex
     - default
   * - ``link_errors``
     - short, long, stray, wrong BX and ID, missing frames, window edges, a frame open at the deadline, each in
       mid-run with the next event intact
     - default, 4 and 9 regions
   * - ``id_learning``
     - a bad first header, links coming up one by one, ID wrap, glitches, relearn, a late word on the vote cycle
     - default
   * - ``timing_errors``
     - missing, extra and misplaced markers after lock
     - default
   * - ``commits``
     - 200 random commits of bounds, cones, thresholds and tables, some with a bad CRC
     - default, 32 tracks
   * - ``commit_races``
     - commits 1 to 400 cycles after a flip, in and before the boundary cycle, refused accesses while pending, a bad
       CRC with six events in flight, interrupt registers
     - default
   * - ``resets``
     - each reset alone in mid-traffic and in each commit phase, accesses in the first cycle after release
     - default, 9 regions
   * - ``saturation``
     - every object of full events in region 0, exact lost count with a saturated region field
     - 9 regions
   * - ``boundary_scan``
     - five kinds of particle (absorbed track, neutral excess, electron, photon excess, muon with track) across every
       phi boundary, the phi wrap and an eta boundary set up by a commit, both ways round, each compared by the
       generator with the same particle inside one region
     - every build
   * - ``boundary_cases``
     - a track that links a different cluster in each region, a muon evicted next door, a track truncated at home
       but kept as a halo track, a halo track from outside the sector, a boundary pair cut by z0, owners evicted in
       the region and sector sorts, a neutral weighted through the pile-up cone beyond the halo
     - every build
   * - ``halo_capacity``
     - a halo fuller than the places next to a softer home object of each type, and more home objects than places
     - every build
   * - ``boundary_random``
     - random events with most objects within a halo width of a boundary, under the default halo, then after
       commits of an eta split and of narrow and wide halos
     - every build

Unit testbenches
----------------

The linker, the pile-up weighting, the sorter with the output formatter, and the commit engine have testbenches of
their own in ``dv/unit``. The first three take their expected values from the model's stage functions. The commit
bench checks the cycle rules of the commit against its own model of the specification, and the CRC against zlib.

Coverage, formal and mutants
----------------------------

``make coverage`` merges line and block coverage of all scenarios at the default build and checks the cover points
of ``dv/coverage/dpf_cover.sv`` (commits applied, rejected and refused, each link flag, the timing flag, lost
objects, back-to-back frames, resets in a frame and at a slot start). ``make formal`` proves the deskew FIFO, the
region sorter and the commit engine at small sizes with SymbiYosys. ``make mutants`` plants each fault of
``mutants/table.csv`` in a copy of the RTL and runs the test named in its row.
