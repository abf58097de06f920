Track finder architecture
=========================

The track finder takes the stubs of one phi sector on six links, fills a Hough array in (q/pT, phi) per event, reads
out its candidates on two lanes, fits each candidate and sends the kept tracks on two output links. An event arrives
every 66 cycles of the 440 MHz clock and nothing can stall, so, as in Dahlia-PF, every unit runs on one fixed schedule
counted from the slot start S. The data only decide what is written, never when. Every event therefore leaves its
header at S + 199 whatever its stubs, and the bound checkers confirm this on every event.

.. code-block:: text

   stub links x6 --> link_rx x6 --> event_builder --(aligned stubs, tag)--> stub store --> Hough fill
                         ^                 |                                                   |
   markers --> timing ---+                 |                                        Hough array (2 buffers)
                  ^                        |                                                   |
                  |                        |                                        readout lane 0 | lane 1
                  |                        |                                                   |
                  |                        +--(tag, link errors)--> status <-- counts --  fit lane 0 | fit lane 1
                  |                                                   |                        |
   APB ------> config (shadow, live A/B, commit engine, counters) <---+              output 0 | output 1 (FIFO)
                  |                                                   +--(header)-->     |          |
                  +--(live banks, bank select per event)--> every unit              out link 0  out link 1

Schedule
--------

Every step is a fixed delay after S and carries the event's context with it: the bank select and epoch from the
slot start, the stub store buffer and the Hough buffer.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle after S
     - Unit
   * - header window of the stub links
     - 0 to 15
     - link receivers
   * - aligned stub i of every layer
     - 17 + i
     - event builder
   * - Hough fill of stub i, in the cells
     - 17 + i + FILL_LAT, FILL_LAT = 6
     - Hough fill
   * - link flags, timing error and drops final
     - 80
     - event builder
   * - candidate j of a readout lane, j below 64
     - R0 + j, R0 = READOUT_START = 89
     - readout
   * - front counts (excess stubs, cell overflows, candidates, truncations)
     - 160
     - front
   * - fit result of candidate j
     - R0 + FIT_LAT + j, FIT_LAT = 40
     - fit lane
   * - output frame start, FIFO read of track 0
     - 198
     - status, output
   * - output header and event status
     - 199
     - output, status
   * - output track j
     - 200 + j
     - output

An event is in flight from S to S + 199, so up to four events overlap. The last fit result of an event comes at
S + 192, before the next event's first result at S + 195, and the last output word at S + 263, before the next
header at S + 265.

Units
-----

Timing, link receivers and event builder
   These are Dahlia-PF's units, made generic over the number of links, their header type codes and the ID vote.
   The track finder uses six links with type codes 8 to 13 and a vote of four links. The builder releases stub i of
   every layer in cycle S + 17 + i with the event tag.

Stub store
   Three event buffers of six layers of ``N_STUBS`` stubs, written in ID order as the stubs arrive. Three buffers
   cover the events whose stubs are still being fetched by the fit lanes while the next event is written. Stubs with
   an ID of ``N_STUBS`` or more are counted as excess and not stored.

Hough fill and readout
   Each stub is turned into its track line and the bend window of its layer in a short pipeline, and every column
   fills up to two adjacent rows per layer. Every column has two buffers, chosen by event parity, so one event is
   read out while the next one fills. Each column registers its own copy of the read buffer select, loaded at the
   read setup of every event, so no single flop drives the cell multiplexers of the whole array. The two readout lanes walk outward from q/pT = 0, one candidate per cycle per
   lane from S + R0, and empty columns cost no cycle. A lane fits its first 64 candidates and counts the rest.

Fit lanes
   Each lane fetches the candidate's stubs from the stub store, selects one stub per layer, applies the weights of
   the hit pattern, computes chi-squared, applies the cuts and the duplicate test and formats the track word. The
   pipeline is exactly FIT_LAT cycles long, and every candidate comes out as exactly one of kept, rejected or
   duplicate. The weighted sums are built as two modules split at the register that holds the pattern's 24
   weights, because the whole stage is too large to lay out in one piece. ``dpf_tf_fit_weights`` picks the weights
   from the event's bank, and ``dpf_tf_fit_sums`` holds the products, the registered adder tree and the fitted point.

Output lanes
   Each output lane counts the results of an event over the 64 cycles after the first one and writes the kept track
   words into a 128-entry FIFO. At S + 198 the lane takes the header from the status unit, adds its count and starts
   reading the FIFO, so the header leaves at S + 199 and track j at S + 200 + j.

Status
   The status unit keeps the tag of every event between S + 17 and its frame in a four-entry table, adds the link
   errors and drops at S + 80 and the front counts at S + 160, and starts both frames 38 cycles after the front
   counts. The event status port follows at S + 199 with the lane counts of the output lanes. The event ID is the
   expected ID when it was learned at the slot start, and otherwise the slot's majority ID or 0.

Configuration
   The generic APB register file and commit engine of Dahlia-PF hold the shadow bank and the two live banks of 512
   words. Every event count, the link and timing interrupts and the event's exit from the commit engine's in-flight
   count are taken from the event status at S + 199. Each event carries its bank select, so it sees one configuration
   from the fill to the formatting even when a commit flips the banks while it is in flight.

Output FIFO
-----------

The kept tracks of an event are written from S + R0 + FIT_LAT and read from S + 198, so every FIFO holds a full event
while its frame is sent and the first tracks of the next event are written behind it. The next event starts writing
at S + 66 + R0 + FIT_LAT, three cycles before the first read, so the FIFO holds at most 196 - R0 - FIT_LAT entries,
which is 67 here: 64 words of the event being sent and 3 words of the next. This count is taken from the write and
read enables, which is what the output checker tracks, and the checker asserts that it never goes past 67 and that
the FIFO never overflows or underflows. Because the reads run two cycles ahead of the link, a count that keeps each
word until it leaves the link reaches 69. The peak grows as R0 + FIT_LAT shrinks (89 entries with R0 87 and
FIT_LAT 20), and 128 entries cover any R0 + FIT_LAT of at least 68 cycles.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size at the default build
     - Kind
   * - stub store, 3 buffers x 6 layers x 64 stubs x 38 bits
     - 43,776 bits
     - flops, read by ID in parallel by both fit lanes
   * - Hough array, 2 buffers x 16 x 32 cells x 6 layers x 14 bits
     - 86,016 bits
     - flops, filled in parallel in every column
   * - output FIFOs, 2 x 128 x 64 bits
     - 16,384 bits
     - one 1R1W RAM each, the ASAP7 register file at layout
   * - shadow and live configuration banks, 3 x 512 words
     - bits that exist in the word map only
     - flops, the live banks read in parallel

A stored stub keeps r, phi and z, because the bend is used only at the fill. The RAM wrapper ``dpf_ram_1r1w`` is a
plain array in simulation and for sizes up to 4,096 bits. The layout flow defines ``DPF_ASAP7_MACROS``, which turns
a 128 x 64 instance into the platform's 1R1W register file (``fakeregfile_128x64``) with its read and write clocks
tied to ``clk``.

Shared with Dahlia-PF
---------------------

The package ``dpf_base_pkg`` with the schedule, link format and common register offsets, the interfaces
``dpf_lane_if`` and ``dpf_timing_if``, and the units ``dpf_timing``, ``dpf_link_rx``, ``dpf_deskew_fifo``,
``dpf_event_builder``, ``dpf_apb_regs``, ``dpf_commit_engine`` and ``dpf_crc32`` are shared. The track finder's own
package, interfaces and units carry the prefix ``dpf_tf_``, and no Dahlia-PF datapath unit is part of it.

Verification
------------

The reference model in ``dv/tf/model`` is written from the interface specification, and the testbench in
``dv/tf/tb`` compares every frame and every event status with it. Bound checkers assert the schedule and the
invariants on every event: the status and both headers at S + 199, the candidate balance of each lane, the FIFO
bounds, contiguous frames with the end of event on the last word, and the bank and epoch of each event.
