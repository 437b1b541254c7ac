Known issues
============

Features not built yet
----------------------

None are known.

Failing tests
-------------

None are known.

Departures from the specification or the requirements
-----------------------------------------------------

None are known.

Verification not run yet
------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - line and branch coverage
     - it is measured once every unit runs at the top level
   * - the log through ``wg_top``
     - ``log_rec`` and ``log_master`` check the units against the log
       rules, and the existing top-level tests keep ``ENABLE`` at 0. No
       top-level test writes the ring yet
   * - the formal build of the frame-end unit and the rule counters
     - they are linted and elaborated in the large and small builds only,
       like the other units, and have no proof yet
   * - formal proofs at the top level
     - the proofs cover the calendar, the release line, the epoch
       controller and the ACL scan as units. That every decision belongs
       to exactly one epoch and that host writes never alter the active
       epoch are not proved on the whole formal build yet. The ACL proof
       takes about 9 minutes, so it runs with ``make formal-slow`` outside
       CI, and its cover of a hit among several matching rules is
       undecided
   * - layout, routed-netlist equivalence and the netlist test from X
     - they belong to a release, which also needs the missing features.
       ``make synth`` was run and met 2.5 ns by its estimate before
       placement only

Design notes
------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - the log builder holds a 64-bit time for each of its 61 sources in
       the large build, about 3,900 flops
     - the time of the event cycle is exact for every cause this way. A
       shared time table indexed by event cycle would be smaller and is
       the fallback if area is short
   * - two paths had little slack in synthesis: the safe descriptor from
       the epoch register through the release line to ``desc_o`` (about
       1,600 loads) and the 26-way key-queue select of the calendar
     - both met 2.5 ns before placement (``make synth-units``). They are
       the first to check after placement, and registering the output of
       each is the planned fix if one fails
   * - the frame-end unit keeps one spill register per port for the sends
       of a record whose release entry is taken again before the policer
       or the counters took them
     - a second such record on one port before the first spill leaves
       would need the policer to refuse charges for about a calendar
       round. An assertion (``SpillFree_A``) watches for it, and nothing
       recovers the send
   * - a decision is matched to its frame by the 4-bit release handle
     - a decision later than three reuses of its entry would match a newer
       frame. Lookups are late by at most two calendar rounds, far less
       than that
   * - SYNC and the write pass of a trie fill handle one word at a time,
       about 3 cycles a word, so a SYNC of the large trie takes about
       130,000 cycles
     - the specification sets no limit. A row-wide copy would be faster
