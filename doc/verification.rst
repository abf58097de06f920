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

``dv/tb`` is a module-based testbench. A player drives the five links, the timing markers and the APB master from a
stimulus file through bus-functional models that the track finder's testbench shares, and the output monitor
collects frames. For every frame the scoreboard checks:

* all 66 words against the model;
* that the last word arrives exactly ``OUT_OFFSET`` cycles after the event's deadline;
* that it arrives at most 360 cycles after the event's last input word;
* the object balance, from the objects-represented fields and the lost count;
* that the epoch only steps up by one, only at bunch crossing 0, and restarts at 0 after a core reset.

At the end every expected frame must have arrived exactly once. All runs use random initial state
(``--x-initial unique`` with ``+verilator+rand+reset+2``) and the bound checkers in ``rtl/chk``.

The model also follows IRQ_STATUS and IRQ_MASK to the cycle, with the set, clear and reset cycles of the interface
specification ("Interrupts"). Every IRQ_STATUS read is compared exactly, and the testbench refuses an IRQ_STATUS read
without an expected value. The scoreboard checks ``irq`` in every cycle from cycle 1, the first after the reset that
starts every test, to the end of the run, and fails when it has not checked all of them.

The model also follows the commit phases, LAST_CRC, STATUS, LIVE and the counters to the cycle, so every APB read
is compared exactly, and the generator stops when a read would be left without an expected value. It decodes each
transfer in the first cycle of its access phase without ``rst_apb`` and follows the hold and the second decode
across an APB reset that the interface specification describes (Resets). The APB master holds a transfer until
``pready``, reports ``pready`` in the first access cycle and any response outside an access phase, and reports an
access that cannot start in its cycle because the one before has not completed. One thing is left
open. A frame whose last output word falls within two cycles of the first cycle of a core reset may appear or not,
and the scoreboard accepts either.

The test builds use an ``ORBIT_BX`` of 72 unless their line in ``dv/top_tests.txt`` gives another in a fourth
column. ``commit_unlocked`` runs at the design default of 3564, so that its commit waits out a whole orbit of the
shipped design after the lock.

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
       CRC with six events in flight, each interrupt bit set, read, masked and unmasked on ``irq`` and cleared, and
       clears of the link, applied and rejected bits in the cycle that sets them and in the cycle after
     - default
   * - ``commit_unlocked``
     - a COMMIT accepted after both resets and over 4,000 cycles before the first orbit marker, with only bunch
       crossing markers running, its phases, LAST_CRC and refused accesses while the timing is unlocked, and its
       apply at the first orbit boundary after the lock, with LIVE, STATUS, IRQ_STATUS, ``irq`` and the epoch in the
       frames around that boundary
     - default at ``ORBIT_BX`` 3564
   * - ``register_edges``
     - copies ending at S - 2, S - 1 and S of an orbit boundary, good and bad, a drain after a flip, reads of STATUS,
       LIVE, LAST_CRC, IRQ_STATUS and the counters around two locks, two learns, counter and CNT_TIMING increments,
       CLEAR_COUNTERS in, before and after an increment and in a decision cycle, and two core resets, one in a
       commit's decision cycle
     - default
   * - ``resets``
     - each reset alone in mid-traffic and in each commit phase, accesses in the first cycle after release,
       IRQ_STATUS and IRQ_MASK after each reset
     - default, 9 regions
   * - ``short_resets``
     - core resets of exactly one cycle at S + 23 inside an output frame, on a frame's first and last words, in a
       header window and in a commit's copy, each with a read in the reset cycle or the first cycle after and the
       relock at the next orbit marker, and APB resets of one cycle in mid-traffic with a read in the first cycle
       after, a write held over the reset, a write decoded again after it, and one in a commit's orbit wait
     - default, 4 and 9 regions
   * - ``apb_timing``
     - reads and writes three cycles apart (read after write of one register, write after read, the constants), a
       read of STATUS, LIVE, LAST_CRC, IRQ_STATUS and each counter whose value changes in its decode cycle and one
       whose value changes in its completion cycle, and each reset alone in a decode cycle, in a completion cycle
       and just before a decode. The generator checks on the model that every transfer was decoded and completed
       in the planned cycles and that each read saw its change where planned
     - default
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
It also checks ``pready``, ``pslverr`` and ``prdata`` in every cycle against the wait-state rule, and runs transfers
with ``rst_apb`` and ``rst_core`` in their decode and completion cycles.

The sorter's two networks also have benches of their own in ``dv/unit/sort_stages``, at the default sizes and at
the reduced sizes that are laid out (a ranking of 14 candidates to 8, a list of 16 merged with 8). Each compares
every result with a plain sort written in the testbench, over directed cases (no eligible candidate, only halo,
equal pT, a tie across the kept boundary, a region that beats the whole list, ties across regions, back-to-back
inputs at the minimum spacing) and 2,000 random inputs, and checks the latency and that results hold between
updates.

Coverage, formal and mutants
----------------------------

``make coverage`` merges line and block coverage of all scenarios at the default build and checks the cover points
of ``dv/coverage/dpf_cover.sv`` (commits applied, rejected and refused, each link flag, the timing flag, lost
objects, back-to-back frames, resets in a frame and at a slot start, hadronic clusters, EM clusters and muons in the
halo of a region, a home object evicting a halo object from a full region list, and an event with a non-zero count
of objects linked across a boundary). ``make formal`` runs the proofs and ``make mutants`` plants each fault of
``mutants/table.csv`` in a copy of the RTL and runs the test named in its row.

Coverage
~~~~~~~~

The target is 90 % of lines and branches together, and every cover point must be hit. Lines that cannot be reached
in simulation are listed with their reason in ``dv/coverage/exclusions.txt``.

.. list-table:: Measured coverage of the default build over 21 scenarios
   :header-rows: 1

   * - Measure
     - Hit
     - Result
   * - lines
     - 427 of 427
     - 100.0 %
   * - branches
     - 486 of 490
     - 99.2 %
   * - lines and branches
     - 913 of 917
     - 99.6 %
   * - cover points
     - 20 of 20
     - all hit

The branches left are the out-of-range arm of the counter read in ``dpf_apb_regs``, which the address decode never
lets through, the saturated arm of a region's trailer count in ``dpf_sorter``, which only the nine-region
``saturation`` scenario reaches, and two arms of ``cone_of`` in ``dpf_linker_lane``, which is called with
constant slots.

Formal proofs
~~~~~~~~~~~~~

``make formal`` runs every SymbiYosys job in ``formal/`` with a limit of 300 s each. A job passes only when its
proof or cover run ends in PASS, so a time-out or an undecided induction fails the target just as a counterexample
does. Every proof below is unbounded: abc pdr finds its own invariant, and the k-induction jobs carry helper
assertions on internal state (the merge pipeline registers, the copy index) that the same run proves.

.. list-table:: Formal jobs
   :header-rows: 1

   * - Job
     - What is proved
     - Engine
     - Model
     - Time
   * - ``dpf_deskew_fifo``
     - the count, no overflow or underflow, and a tracked word leaves in order, once
     - abc pdr
     - 2-bit words, 5 entries
     - 3 s
   * - ``dpf_region_sorter``
     - entries in (home, pT) order, the count, the place of a tracked object, every home object stored or flagged
       lost
     - abc pdr
     - 4 entries, 3-bit pT
     - 3 s
   * - ``dpf_commit_engine``
     - flips only at a boundary and at least one orbit apart, the epoch steps with the flip, drain and orbit wait end
       when they should, no event in flight on the inactive bank during copy and orbit wait, a pending commit is idle
       again within ``CFG_WORDS`` + one orbit (322 cycles here) of locked timing from the first cycle in which the
       inactive bank holds no event, and a live bank changes only after a copy cycle in which it was inactive and held
       by no event in flight
     - smtbmc yices, k-induction depth 3
     - one bit per word, ``ORBIT_BX`` = 6 (66 cycles), orbit locked by a free marker after each core reset, at most 8
       events in flight, CRC cut free
     - 3 s
   * - ``dpf_sort_merge``
     - the list is in strict key order with live entries first, holds min(old + incoming, ``N_OUT``) entries, and a
       marked incoming entry sits at its rank while that is below ``N_OUT`` and is gone after
     - smtbmc yices, k-induction depth 4
     - reduced package, 8 list entries, 3 incoming
     - 50 s
   * - ``dpf_sort_merge_cover``
     - a full list with a marked entry that fell off, and one at the last place, are both reachable
     - smtbmc yices, cover depth 16
     - as ``dpf_sort_merge``
     - 2 s

Times are wall-clock on the shared build machine. At full size the commit bound is 256 + 11 x ``ORBIT_BX`` cycles
(39,460 with 3564 bunch crossings per orbit), counted from the first cycle with the inactive bank empty, which is the
cycle after the last event on it ends. The count only runs while the timing is locked, because a COMMIT accepted
before the lock waits as long as the first orbit marker takes.

The sector merge is proved on the shipped module read with a reduced stand-in for ``dpf_pkg``
(``formal/dpf_pkg_merge.sv``), because the merge network of the full list does not decide in time. The commit engine
is proved at its full 256 words with a mask that keeps bit 0 of each word, because the full live banks do not
decide in time either. The merge model leaves out the following:

* the sizes, 8 list entries and 3 incoming instead of 64 and 32, with 2-bit pT, region number and slot instead of
  16, 4 and 6 bits, so at most four regions merge into an event and the network has four levels (one, two and one
  per cycle) instead of seven;
* the candidate fields other than valid and pT, which travel through the network with pT;
* the sorter around the merge, which is replaced by assumptions: merges at least three cycles apart with the region
  and its number held, a region used at most once per event, and each ranked region in strict (pT, slot) order.

Any incoming entry may be marked, so the marked-entry property together with the list size says that after every
merge the list holds exactly the ``N_OUT`` best entries of the event, each once. The merge helpers hold each pipeline
register equal to the network levels before it, which the wrapper computes again from the list and the held region.
In the commit model each live bank holds one bit per configuration word, so the 256-cycle copy and the choice of bank
are those of the RTL while the word map is not. The timing unit is replaced by an orbit counter that stays unlocked
after a core reset until a free marker input locks it, as the timing unit does, so a commit may start before the lock
and wait there any number of cycles. Slot starts and event ends are free within the in-flight limit, which covers any
event latency.

The bound checkers carry the same properties as concurrent assertions, so every top-level and unit test checks them
at full size:

.. list-table:: Assertions of the proved properties
   :header-rows: 1

   * - Proof
     - Assertions
   * - region sorter order and home objects kept or flagged lost
     - ``a_sorted``, ``a_home_first`` (``dpf_regionizer_chk``), ``a_home_kept_or_lost`` (``dpf_region_sorter_chk``)
   * - sector merge order and size
     - ``a_list_order``, ``a_list_count`` (``dpf_sorter_chk``)
   * - sector merge keeps every entry once
     - ``a_list_kept``, ``a_merge_kept`` (``dpf_sorter_chk``)
   * - commit bound
     - ``a_commit_bound`` (``dpf_config_chk``)
   * - copy never writes a bank in use
     - ``a_copy_not_active_a``, ``a_copy_not_active_b`` (``dpf_config_chk``)

Mutants
~~~~~~~

A mutant is killed when the test of its row fails after a good build, whether through the scoreboard, a bound
checker assertion or the testbench's cycle watchdog. A build error or a wall-clock time-out is never a kill, and a
kill counts only where the unmutated design passes the same test. A survivor gets a new test, an eqy proof of
equivalence, or a line in ``dv/known_issues.txt``, and at most two survivors may be waived in ``mutants/waivers.csv``
with a written argument.

The table holds 44 rows over the six units of Dahlia-PF, 21 of them in control logic. M52 and M59 plant the same
faults on the same lines as M06 and M21, and all four are killed. The last full run of the table gave the following
results.

.. list-table:: Mutant results
   :header-rows: 1

   * - Result
     - Rows
   * - killed
     - 40
   * - survived, waived
     - 2 (M02, M22)
   * - survived, listed as known issues
     - 0
   * - proved equivalent
     - 2 (M56, M57)
   * - no build
     - 0

Several faults never reach the ports of the block and are killed by a bound checker. M32 sets the header-seen flag
of a link receiver at reset, and M60 sets it in every cycle of a window, header or not. ``a_header_seen_running`` in
``dpf_link_rx_chk`` asserts that a receiver holds a seen header only while slots run, so it fires in the first
cycles after reset for both. M36 and M39 set the header-taken and header-ok flags at reset and are killed in the same
way by ``a_header_taken_seen`` and ``a_header_ok_running``. M47 inverts the vote-count test of the event ID
relearning, so a relearn is raised outside the decision cycle and ``a_relearn_when_learned`` fires. M53 pops link
FIFO heads of the wrong event parity, which ``a_head_in_order`` catches (both in ``dpf_event_builder_chk``).

The two proved rows are run by ``make formal`` as eqy jobs, listed in ``mutants/proved.txt``:

.. list-table:: Mutant proofs
   :header-rows: 1

   * - Row
     - Job
     - Model
     - Strategy
     - Time
   * - M56, default of ``trk_em_home`` in ``dpf_linker_resolve``
     - ``dpf_mutant_M56``
     - default size, every flop powers up at zero, the EM flags left unmatched, 53 partitions
     - abc pdr
     - 56 s
   * - M57, latency check in ``dpf_puppi_lane``
     - ``dpf_mutant_M57``
     - ``N_TRK`` 2, ``N_HAD`` 2, ``N_EM`` 1, ``N_MU`` 1, 631 partitions
     - SAT, abc pdr for the distance cuts and the weight stage
     - 175 s

Times are processor time on the shared build machine, with one partition at a time. M56 sets a flag that is read
only when ``trk_em_won`` is set, and the loop that sets ``trk_em_won`` writes the flag in the same clock. M57 changes
a check whose left side is 24 or 26 at every legal ``N_TRK`` and 18 at the reduced size, against 34, so the check is
generated in neither version and both elaborate to the same netlist. The lane is proved at the reduced size because
eqy splits it into about 5,500 one-bit partitions already at 4 tracks. Each job fails when a killed row of the same
module is planted instead (M38 in the M56 job, M50 in the M57 job). The waivers of M02 and M22 give their arguments
in ``mutants/waivers.csv``.

Gate-level checks
-----------------

``make gl`` runs two checks on the netlist that ``make synth`` writes for the default build. The first is the
``full_occupancy`` scenario with the top-level testbench and the model's expected frames, on the netlist in place
of the RTL. Verilator has no UDP support and needs far more memory for a cell instance than for the same logic
written out, so the runner splits the netlist into its modules and has Yosys replace every cell by its Liberty
function (typical corner), one module at a time. Even so, the 1.5 million cells take Verilator over 15 GB just to
read in one run, so each unit under the top is verilated and compiled on its own into a protected library, and the
top module of the netlist instantiates their wrappers. The bound checkers are left out, because the netlist has
none of the modules they bind to.

The second check starts the netlist from X in Icarus, with the platform's own cell models, holds both resets for
8 cycles and then checks ``out_valid``, ``out_first``, ``out_last``, ``pready``, ``pslverr`` and ``irq`` for
400 cycles with idle inputs. Any X or Z on one of them fails the check.
