Dahlia-PF architecture
======================

Dahlia-PF turns the tracks, calorimeter clusters and muons of one sector into the 64 highest-pT pile-up-weighted
candidates of each event. An event arrives every 66 cycles of the 440 MHz clock, and nothing in the block can stall,
so every unit runs on one fixed schedule that starts at the slot boundary. No unit waits for data or changes its
timing with the data. That is what makes the latency constant, and the tests confirm it on every event rather than
rely on it.

.. code-block:: text

   links x5 --> link_rx x5 --> event_builder --(aligned lanes)--> regionizer ==(region sets)==> linker lanes
                    ^                |                                              |
   markers --> timing               +--> vertex ---------------------------------+  v
                    |                                                            puppi lanes
                    v                                                               |
   APB ------> config (shadow, live A/B, commit engine, counters) <-- output <-- sorter
                    |                                                  |
                    +--(live banks, bank select per event)--> every unit   +--> output stream

Schedule
--------

The timing unit locks to the first orbit marker after a core reset and then free-runs. A slot starts every sixth
bunch crossing (cycle S). Every unit is started by a strobe that is a fixed delay after S, and every strobe carries
the event tag (event ID, BX, bank select, epoch, error flags and counts known so far).

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle after S
     - Unit
   * - header window
     - 0 to 15
     - link receivers
   * - aligned object i of every link
     - 17 + i
     - event builder
   * - deadline D, last possible input word
     - 79
     - link receivers
   * - region set i of a lane
     - 84 + 11 i
     - regionizer
   * - vertex ready
     - 104
     - vertex
   * - region candidates
     - + 48 after the region set
     - linker lane
   * - weighted candidates
     - + 48 after the candidates
     - pile-up lane
   * - output word 0
     - + 24 after the last region's weighted candidates
     - sorter and output
   * - output word 65
     - D + 245 with six regions
     - output

With six regions one lane handles a region every 11 cycles, which is exactly one event in 66 cycles. Seven to nine
regions use two lanes.

Units
-----

Link receivers and event builder
   Each link receiver parses its own stream word by word. A word outside a frame is tried as a header, and a frame
   closes on its count, on end-of-event, on valid low or at the deadline, so a bad frame never takes the next
   event's header. Accepted objects go into a small deskew FIFO per link, and the builder releases object i of all
   five links together in cycle S + 17 + i. The builder also learns the expected event ID from a majority of links
   over two slots, which lets a core reset in mid-run recover without help from software.

Regionizer
   Every object is tested against the core and halo windows of every region in one cycle, with phi taken modulo
   1024. An object of any type goes to its home region and, as a halo object, to every other region whose halo
   contains it. Each region keeps a top-K insertion sorter per object type, fed two tracks and one of each other type
   per cycle in canonical order. The sort key puts home objects ahead of halo objects, so a crowd of halo objects
   from a neighbouring jet can never push out a home object. Two banks alternate between events, so the lanes read
   one event while the next one fills the other bank.

Vertex
   The vertex finder builds a 64-bin pT-weighted z0 histogram while the tracks stream past, then finds the heaviest
   window of a few bins. It is ready before the first pile-up lane needs it.

Linker
   A linker lane takes a region every 11 cycles. In the scan phase three clusters per cycle are compared with every
   track through pipelined distance units, and the best track of each muon and EM cluster and the best hadronic
   cluster of each track are kept. In the resolve phase, which overlaps the next scan, the claims are arbitrated,
   the EM and hadronic energies are compared with the resolution tables, and the candidates are formed in fixed
   slots, one per input object. Halo objects link exactly like home objects, so a track and a cluster on two sides
   of a region boundary are linked in both regions. Each candidate is marked halo when its position object (the
   track, or the cluster or muon of a candidate without a track) is a halo object, and it counts only the objects
   whose home is its own region.

Pile-up weighting
   A pile-up lane removes charged candidates away from the vertex and computes, for every photon and neutral hadron,
   alpha from the nearby vertex-compatible charged candidates. The sum is kept in a normalized fixed-point form with
   constant reciprocal and log2 tables, and the weight comes from a configured table indexed by the distance of alpha
   from the region's median in RMS units.

Sorter and output
   The sorter drops the halo candidates, sorts each region's remaining candidates by pT in a bitonic network padded
   to 64 entries, keeps the first 32, and merges them into the event's sector list of 64. The ranking network has a
   register every three comparator levels, so a region's ranking takes eight cycles. The merge is a bitonic network
   too. The list and the ranked region are both in order, so with the region padded to 64 places and reversed, the
   better entry of each pair of places leaves the best 64 as a bitonic sequence. Six half-cleaner stages then sort it
   over the three cycles of a merge. A home object carried by a dropped halo candidate (for example a home cluster
   absorbed by a track of the next region) is counted as linked across a boundary, so no object is ever credited to
   another region's candidate. The output formatter sends the 64 candidate words and two trailer words back to back.
   Every object that is not represented by an output candidate is counted by cause, and the first trailer word
   carries the exact total.

   A particle on a region boundary comes out once: the region that is home to its track (or, without a track, to its
   cluster or muon) emits it, and the neighbour links the same objects but drops the result. Both regions agree only
   when each holds every object involved, which is why the default halo (40 counts) is as wide as the largest
   default linking cone.

Configuration
   Software writes the shadow bank over APB and commits it with a CRC. The commit engine waits until no event in
   flight uses the inactive live bank, copies the shadow into it while computing the CRC, and flips the active bank
   at the next orbit boundary if the CRC matches. Each event carries its bank select from its slot start, so it sees
   exactly one configuration while up to six events are in flight.

Shared units
------------

The timing unit, link receiver, deskew FIFO, event builder, CRC, commit engine and APB register file are shared with
the track finder, which is built beside Dahlia-PF and instantiates them with its own parameters. They import only
``dpf_base_pkg``, which holds the slot schedule, the link header and object fields, the commit phases and the common
register offsets and bit numbers. None of them depends on the Dahlia-PF datapath. ``dpf_config`` is the Dahlia-PF
glue around them. It gives the register file and the engine the word layout as default and mask words, wires each
counter and interrupt bit to its event, and decodes the live banks into the configuration that the datapath reads.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter
     - Dahlia-PF
     - Track finder
   * - event builder
     - ``LINKS``
     - 5
     - 6
   * - event builder
     - ``LINK_TYPES`` (header type of link l)
     - 1, 1, 2, 3, 4
     - 8 + l
   * - event builder
     - ``VOTE``
     - 3
     - 4
   * - commit engine, APB register file
     - ``WORDS``
     - 256
     - 512
   * - commit engine
     - ``ADDR_W`` (word index width)
     - 8
     - 9
   * - APB register file
     - ``ADDR_W`` (byte address width)
     - 12
     - 13
   * - APB register file
     - ``INC_W`` (counter increment width)
     - 10
     - 16

``VOTE`` is the number of links whose well-formed headers must agree on an event ID for a majority. The lanes also
carry that majority of the event's own slot (``major_valid``, ``major_id``) from ``first`` to ``last``, which the
track finder needs for events whose ID is not learned. Bits outside ``MASKS`` do not exist. They are never stored and
read as 0, and the CRC covers the words as read back. The shadow window of the register file starts at
1 << (``ADDR_W`` - 2) and the live window at 2 << (``ADDR_W`` - 2), so they sit at 0x400 and 0x800 in Dahlia-PF and
at 0x800 and 0x1000 in the track finder. Each holds ``WORDS`` words, and the counters follow 0x040 one word apart.

Storage
-------

The region banks, the sorter lists and the live configuration banks are flops, because they are read in parallel.
A stored object keeps only the 52 bits used downstream. The deskew FIFOs are small flop arrays behind their own
module.

Verification
------------

The reference model in ``dv/model`` is written from the interface specification. It reads the same cycle-level
stimulus as the testbench and produces the expected frames, one per configuration epoch that an event may carry
around a commit. The testbench in ``dv/tb`` plays the stimulus through bus-functional models of the links, the
timing source and the APB master, and a scoreboard compares every frame, checks the latency from the deadline and
from the last input word, and checks the object balance.
