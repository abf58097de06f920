Design review
=============

The plan was reviewed before any RTL was written, by readers who had only the requirements and the plan. Each finding
below is a concrete case that broke the plan, the fix that went into the design, and the test that exercises it.
Test names are top-level scenarios of ``dv/model/gen.py`` run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - A COMMIT written just after a flip starts copying into the bank that the events started before the flip still
       read, so those events see a mix of old and new words. A bad CRC does the same damage because the check comes
       after the copy.
     - high
     - The engine counts the events in flight per bank and starts the copy only when no event carries the inactive
       bank.
     - ``commit_races``, ``commits``
   * - R2
     - A track and an EM cluster with different home regions are linked in one region and emitted again in the other,
       so an object is output twice or lost without being counted.
     - high
     - First fixed by linking home objects only, with clusters and muons kept in their home region. That fix output
       boundary particles twice (C1), so it was replaced by the rules of R9 to R11.
     - see R9 to R11
   * - R3
     - A missing end-of-event keeps a frame open, so it swallows the next event's header, and a stray word before a
       header is taken as a bad header.
     - high
     - A frame closes on its count, on end-of-event, on valid low, or at the deadline. Words outside a frame are
       strays, counted against the slot they arrive in, and the next word is tried as a header.
     - ``link_errors``
   * - R4
     - After a core reset alone, the local event counter restarts at 0 while the sources go on counting, so every
       header fails the event-ID check forever.
     - high
     - The expected event ID is learned from the headers after lock and relearned after every core reset. Until it is
       learned only the BX is checked, and a status bit says so.
     - ``resets``, ``id_learning``
   * - R5
     - At nine regions the per-region trailer fields are 7 bits wide, so one full event with all objects in one region
       saturates its field and the object balance cannot be checked from the trailer.
     - medium
     - The first trailer word carries one exact lost count. Per-region counts are saturating diagnostics and the
       counts by cause are status counters.
     - ``saturation``
   * - R6
     - A latency that is constant from the actual last input word cannot hold for short events, because frames leave
       back to back on the slot grid, and a test of full late-phase events only could not fail.
     - medium
     - The latency is constant from the slot deadline and checked on every event. The latency from the actual last
       input word is measured on every event and must stay within 360 cycles.
     - every top-level test
   * - R7
     - A pile-up track that is home in one region and halo in another is removed by both lanes and counted twice.
     - medium
     - Removals are counted only for candidates that are not halo duplicates.
     - ``pileup``, ``halo_wrap``
   * - R8
     - The region banks were sized at about 35,000 flops, but two banks of six regions by 56 objects of 64 bits are
       43,008 and nine regions with 32 tracks need 73,728.
     - low
     - Only the fields used downstream are stored (52 bits per object).
     - ``make synth`` flop count
   * - C1
     - A track at the edge of region 0 and its hadronic cluster just inside region 1 cannot link, because the cluster
       only reaches region 1, where the track is a halo track. Both regions emit the energy, so the sector reports it
       twice. The object balance still holds.
     - medium
     - Fixed by the change of R9.
     - ``boundary_scan``
   * - C2
     - A soft pile-up track inside the EM cone of a hard photon becomes its best track, the pair forms an electron,
       and the z0 cut then removes the whole photon energy.
     - high
     - An EM link forms an electron only when the cluster's excess over the track pT is within the EM resolution
       threshold. Otherwise the cluster yields a photon with the excess and the track stays a separate charged hadron.
     - ``em_pileup``, linker unit testbench
   * - C3
     - A short frame whose valid drops before its count keeps the frame open up to the deadline, which swallows the
       next event's header and its first words.
     - high
     - A frame also closes in the first cycle in which valid is low.
     - ``link_errors``
   * - C4
     - One corrupted event ID in the first slot with a header after reset is learned as the expected ID, and every
       later frame is rejected until a core reset.
     - high
     - The ID is learned only when at least three links agree in two consecutive slots, and it is relearned when a
       majority shows a different, steadily incrementing ID for four slots.
     - ``id_learning``

Region boundaries
-----------------

C1 led to a change of the plan: every object type enters the halos, every region links everything it holds, and a
candidate is output only by the home region of its position object. The changed plan was reviewed again in the same
way, and the findings below are covered by the top-level scenarios that run on every shipped build.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R9
     - A 40 GeV charged hadron leaves its track at eta 99 in the core of region 0 and its cluster at eta 100 in the
       core of region 1. Clusters do not enter halos and halo tracks do not link, so region 0 emits a 40 GeV charged
       hadron and region 1 a 40 GeV neutral hadron. A muon split across a boundary gives a charged hadron and a muon.
     - high
     - Every object type enters the halos and every region links all it holds. A candidate is output only by the home
       region of its position object (the track, or the cluster or muon of a candidate without a track). The default
       halo is 40 counts, the radius of the largest default linking cone.
     - ``boundary_scan`` (five particle kinds across an eta boundary, a phi boundary and the phi wrap, both ways
       round, compared with the same particle inside a region)
   * - R10
     - A home cluster absorbed by a halo track was credited as represented across the boundary. When region 1 holds
       track T and cluster C but not a second cluster C2 that region 0 holds, region 0 links T to C2 and drops C as a
       halo neutral while region 1 absorbs C into its halo copy of T, so no output candidate holds C and the balance
       still passes. A muon evicted from the neighbour's four places, a track truncated in its home region, and a
       halo track from outside the sector lose objects the same way.
     - high
     - No object is credited to another region's candidate. A candidate counts only the objects whose home is its
       region, and a home object in a halo candidate is counted as linked across a boundary. The reference model
       also checks the balance by object identity.
     - ``boundary_cases``, ``boundary_random``
   * - R11
     - Track T (home 0, pile-up z0) and cluster C (home 1) link in both regions. Region 0 removes T's candidate and
       counts T, and the halo copy in region 1 was credited with C, so the trailer shows one lost object instead of
       two. Eviction of the owner's candidate in the region or sector sort does the same.
     - high
     - Covered by the rule of R10, since C is counted in region 1 whatever region 0 does with T.
     - ``boundary_cases`` (z0 cut, region-sort and sector-sort eviction of a boundary pair)
   * - R12
     - A jet in region 0 puts 12 EM clusters inside the halo of region 1. They fill the 12 EM places of region 1 and
       evict the cluster of an isolated electron in its centre, which no other region holds.
     - medium
     - Home objects rank ahead of halo objects in the regionizer, so halo copies only take places that home objects
       leave free. An evicted halo object is not counted.
     - ``halo_capacity``
   * - R13
     - A home cluster evicted in its own region and absorbed by a home track of the neighbour as a halo cluster was
       counted both as truncated and as represented.
     - low
     - The rule of R10 covers it, because the neighbour's candidate does not count halo objects, so the cluster is
       counted once, as truncated.
     - ``boundary_cases``, ``boundary_random`` with the identity check
