Calorimeter trigger design review
=================================

The calorimeter trigger's plan was reviewed before its RTL was written by a reader who had no part in it and had only
the requirements, the plan and the other two blocks' plans for the rules it borrows. The reader worked dense and
back-to-back events, the chain into Dahlia-PF and the budgets through the plan. Each finding below is a concrete
case that broke the plan, the fix that went into the design, and the test or run that covers it. Scenario names are
top-level scenarios of ``dv/calo/model/calo_gen.py`` run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - CT1
     - A dense EM event with seeds on core columns 0, 2, 4 and 6 of every even row gives four clusters in the two
       cycles of a row, while the FIFO and the quality multipliers take one per cycle. Written as they are found,
       two clusters per row are lost and the balance fails.
     - medium
     - The peak rate is stated (three clusters per row and three in any three consecutive rows, with the seed rule
       of CT4), and a short queue of stated depth sits between each finder and its FIFO, with a bound checker on its
       depth.
     - ``dense_clusters`` (33 clusters of each kind, back to back, queue checker on, balance exact)
   * - CT2
     - A 20 GeV charged pion with 6 GeV in the ECAL and 14 GeV in the HCAL, chained into Dahlia-PF: the block sends
       a 6 GeV EM cluster and a 14 GeV hadronic cluster. Dahlia-PF links the track to the EM cluster, which makes an
       electron, and the hadronic cluster leaves as a 14 GeV neutral. A fake electron and the HCAL energy twice.
     - high
     - An EM cluster is sent only when H/E passes, and the failing seeds are counted. Hadronic clusters are seeded
       and summed on each tower's HCAL plus its ECAL when the tower is not inside a sent EM cluster, so the energy of
       a tower reaches the two cluster links at most once.
     - ``hoe_fail``, and the particle test ``dv/calo/chain/run_chain.sh particles`` (pions, electrons and photons
       through the block into Dahlia-PF, each one candidate of its own type)
   * - CT3
     - With 10 (or 6) core columns the ring of 64 towers cannot be tiled: six sectors leave four towers in no core,
       seven put six towers in two cores, and clusters, jets and sums there are found twice.
     - low
     - ``N_CORE`` is 4 or 8, divisors of the ring, checked at elaboration.
     - the model's ring self-test at ``N_CORE`` 8 and 4, and top-level builds at both
   * - CT4
     - With a 3 x 3 local maximum two seeds can be two towers apart, and their 3 x 3 sums then share a row or a
       column of towers, so that energy is sent twice on one link.
     - medium
     - Seeds are 5 x 5 local maxima, so two seeds of one kind are at least three towers apart and their 3 x 3 sums
       never share a tower. The bound falls to 33 clusters of a kind per event at the default and nothing is
       truncated.
     - ``close_showers`` (showers two and three towers apart, sent energy against the model) and ``dense_clusters``
