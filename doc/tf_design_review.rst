Track finder design review
==========================

The track finder's plan was reviewed before its RTL was written by a reader who had no part in it and had only the
requirements, the plan and the Dahlia-PF interface specification for the rules the block borrows. The reader worked
full and back-to-back events, limits and commits through the plan and recomputed its budgets. Each finding below is a
concrete case that broke the plan, the fix that went into the design, and the test or run that covers it. Scenario
names are top-level scenarios of ``dv/tf/model/tf_gen.py`` run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - T1
     - The 24 reserved header bits cannot hold the epoch, the not-learned bit and the 18 link flags, let alone the
       per-lane counts of the balance, and a trailer word would be a stray to Dahlia-PF. The balance of an event could
       not be observed.
     - medium
     - The header carries the epoch, the not-learned bit and the link and timing flags OR-ed into four bits. An event
       status port gives every count of the balance per lane at the header cycle, and counters accumulate them.
     - the status check of every top-level scenario, and ``chain``
   * - T2
     - At 0.25 GeV per count the rounding of pT alone is worth more than 1% below 12.5 GeV, so a pT target of 1% fails
       for most tracks even with exact arithmetic.
     - medium
     - The target is the larger of 1% and one output count, against the float fit with each field rounded to the
       nearest output count.
     - ``tf_accuracy`` (fit accuracy per field)
   * - T3
     - An output FIFO of 85 words overflows at full occupancy, because an event's 64 tracks and the first tracks of
       the next event are both held while the frame is sent.
     - high
     - 128 entries. The peak is 196 - R0 - FIT_LAT entries (67 in this design), counted by the write and read
       enables, and a bound checker asserts that bound.
     - ``full_tracks`` (64 kept tracks per lane in every event, back to back)
   * - T4
     - Lane 0 walked from -x_max towards 0, so a negative jet with 70 candidates truncated a high-pT track next to
       x = 0 that the same event with positive charge kept.
     - medium
     - Both lanes walk outward from x = 0, so a truncated lane loses its lowest-pT candidates.
     - ``dense_jets`` (each charge, with a high-pT track next to x = 0)
   * - T5
     - Even the smallest Hough array leaves the stub store and the fitter lanes far above what can be laid out, so a
       reduced build cannot be laid out.
     - medium
     - The parameter ``N_STUBS`` (16 to 64) and layout unit by unit from one configuration and constraint file.
     - top-level build at ``N_STUBS`` 16; ``make pnr PNR_UNITS="tf_hough_count tf_hough_stub tf_hough_column
       tf_format tf_stub_store_layer tf_output tf_status tf_readout_2col tf_fit_residual tf_fit_weights tf_fit_sums
       tf_fit_chi2"``. Eleven layouts pass at WC and BC: every unit of the plan, the stub store by one layer at
       ``N_STUBS`` 16, the readout lane at 2 columns and the fit lane by its stages, but the solve stage's weight pick
       (``tf_fit_weights``), which has no finished layout after two attempts and is listed as a miss. The register
       file and the commit engine, the same modules as Dahlia-PF's, pass at 16 words (``make pnr
       PNR_UNITS="apb_regs_w16 commit_engine"``). The README's track finder known issues give the figures
