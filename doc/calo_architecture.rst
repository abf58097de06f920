Calorimeter trigger architecture
================================

The calorimeter trigger takes the ECAL and HCAL towers of one phi sector with its halo on four links, finds EM
clusters, hadronic clusters and jets with their energy sums, and sends them on three output links. As in Dahlia-PF
and the track finder, an event arrives every 66 cycles of the 440 MHz clock and nothing can stall, so every unit runs
on one fixed schedule counted from the slot start S. The data only decide what is written, never when. Every event
leaves its three headers at S + ``OUT_DELAY`` whatever its towers, and the bound checkers confirm this on every
event.

.. code-block:: text

   tower links x4 --> link_rx x4 --> event_builder --(aligned words, tag)--> towers --(one row slot every 2 cycles)
                          ^               |                                                  |
   markers --> timing ----+               |                                               window (15 row slots)
                  ^                       |                                    +-------------+-------------+
                  |                       |                                    |             |             |
                  |                       |                               EM finder ---> hadronic     jet finder
                  |                       |                                  queue        finder         |
                  |                       |                                    |          queue      jet sorter, sums
                  |                       +--(tag, link errors)--> status      |             |             |
                  |                                                  |   EM lane (FIFO)  had lane (FIFO)  jet lane (FIFO)
   APB ------> config (shadow, live A/B, commit engine, counters) <--+         |             |             |
                  |                                                  +--(frame start, header)--> out links 1, 0, 2
                  +--(live banks, bank select per event)--> every unit

The shared units (timing, link receivers, event builder, CRC, commit engine, APB register file and the RAM wrapper)
are Dahlia-PF's, used through their parameters: four links of type 5 with the event ID learned from three of them,
and a configuration of 128 words.

The row stream
--------------

The event builder delivers object word i of every link in S + 17 + i, and word 2e + w of link l carries row e, so
the towers unit has a whole row every two cycles. It registers the words, applies the mask and the two thresholds of
the event's bank and sets the saturation bits, and sends row slot s in S + 20 + 2s. There are 33 row slots per event.
Slots 0 to ``N_ETA`` - 1 are the grid rows, and slot 32 is made up two cycles after slot 31 with no towers, so the
next event's slot 0 follows two cycles later and the stream never pauses. The towers unit also counts the masked and
saturated towers and hands the counts on after slot 32.

The window keeps the last 15 row slots, each with its event parity, its bank and its slot index, and shifts once per
slot (``window.shift`` in S + 21 + 2s). Every finder reads its centre row at a fixed place in the window and its
neighbours around it. A row of another event, or a slot that is not a grid row, is zeroed on the way into every sum,
maximum and comparison. That is the only hazard between events, because the last rows of event k are decided while
the first rows of event k + 1 are in the window. Each finder closes an event when its centre passes slot 32.

Cluster finders
---------------

The EM finder takes its centre at ``rows[2]``, so a row is decided when the slot two rows later has arrived. It
handles a centre row in two passes, one in the shift cycle and one in the next, over half of the columns each. Each
pass runs four stages: the seed test (the 5 x 5 raster rule) and per-column sums, the 3 x 3 and 5 x 5 sums, the H/E
and isolation products (one 8 x 14 multiply each), then the compares and the cluster words. The passes cover the core
and three halo columns on each side. Seeds in the halo columns are never sent or counted, because the neighbouring
sector sends them, but those passing H/E still cover their 3 x 3 for the hadronic residual. Without them a hadronic
cluster next to the sector edge would keep the ECAL of a tower that the neighbour already sent, and the ring would
see that energy twice.

The sent seeds of each row go to the hadronic finder's history. They arrive there three shifts after the EM finder
took the row as its centre, so the hadronic finder takes its centre at ``rows[8]``, the earliest row whose
residuals around it are all known. It forms the residual of each tower (HCAL, plus ECAL when the tower is not
covered), then runs the seed test, the 3 x 3 sums and the words in three stages.

Seeds of one kind are at least three towers apart, so a pass brings at most two clusters and three consecutive rows
bring at most three in six cycles. Each finder is followed by a queue of four entries that sends one word per cycle
to its output lane. With one entry leaving every cycle the queue never holds more than two, the event end included,
and a bound checker asserts this. An event's EM results are complete at S + 96 and its hadronic results at S + 107.

Jet finder, sorter and sums
---------------------------

The jet finder works separably. Each new row is reduced along phi as it enters the window (9-tower sums and maxima
and 3-tower strip sums for every core column), and the reduced rows are kept in a shift register that follows the
window. The seed test runs on all core columns of the centre row ``rows[7]`` at once. One shared lane of twelve
stages then sums the 15 kept rows of a seed along eta, forms the four strips and the pile-up estimate, subtracts,
finds the Et bin and calibrates with one 18 x 10 multiply. A row has at most two jet seeds, and the lane takes the
second one in the row's second cycle.

The sorter is an insertion list of ``N_JETS`` registers, highest pT first. Jets arrive in raster order, so a new
jet goes behind every entry of equal pT, which gives the earlier seed the place on a tie. The last jets of event k
are decided only a few cycles before the first jets of event k + 1, so at the event end the whole list and the jet
counts move into a hold copy in one cycle, and the jet link payload is read from there.

The sums unit adds the total Et of every core tower into one sum per core column as the rows arrive. When slot 32
of an event enters, it copies the column sums and runs them through one pair of 16 x 12 multipliers (cos and sin),
one column per cycle, while the next event accumulates. The HT jets are multiplied and added as the finder sends
them. The HT and ET words follow the sent jets on the jet link.

Output and status
-----------------

Each output link has a lane with a FIFO of 128 words (a 1R1W memory behind the RAM wrapper, the platform's 128 x 64
register file at layout) and a small queue of per-event word counts. The words of an event are written as they come,
and its count is queued when its done pulse arrives. The status unit decides the frame start at S + ``OUT_DELAY`` -
1 from the slot counter alone, so a late result can never move a header. At the frame start each lane takes the
next count and sends the header and then the event's words back to back, and the event status leaves with the
headers. At ``OUT_DELAY`` 240 a cluster FIFO holds parts of four events, up to 105 words with 33 clusters in every
event.

Every result of an event is complete at S + ``RESULTS_CYCLE`` (140) at the latest, and the lanes take the counts in
the cycle before the header, so ``OUT_DELAY`` can be as small as 142. A bound checker asserts on every event that
each source has delivered by then.

Configuration
-------------

The register file and the commit engine are the shared ones, with 128 words. An event takes the bank select and the
epoch at its slot start, and the tag travels with the event: the towers unit reads the mask and thresholds of the
event's bank, each finder the seed thresholds, shape limits and calibration of its centre row's bank, and the status
unit the epoch. A commit waits until no event that uses the inactive bank is between its slot start and its header,
so at most four events are in flight at ``OUT_DELAY`` 240.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - row slot s in the window
     - S + 21 + 2s
   * - EM results of an event complete
     - S + 96
   * - hadronic results complete
     - S + 107
   * - all results complete, at the latest
     - S + 140
   * - output headers
     - S + ``OUT_DELAY`` (199 by default, 142 at the least)
   * - last output word
     - S + ``OUT_DELAY`` + 33 on a cluster link, S + ``OUT_DELAY`` + ``N_JETS`` + 2 on the jet link
   * - cluster FIFO peak
     - 105 of 128 words at ``OUT_DELAY`` 240
