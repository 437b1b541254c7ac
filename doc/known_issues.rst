Known issues
============

Features not built yet
----------------------

.. list-table::
   :header-rows: 1

   * - feature
     - reason
   * - policers
     - later in the build order; the ``police`` bit has no effect and
       ``policer_exceed`` is never set
   * - rule counters
     - later in the build order; table 8 has no unit behind it yet
   * - frame-end charges and the open-header timeout
     - they serve only policers and counters, which come first
   * - log master
     - later in the build order; no record is written to the ring
   * - checksum walk
     - the walk engines of the tables are not built, so an arm cannot yet
       reach ARMED through a real comparison
   * - SYNC
     - the copy of the active view into the shadow is not built in every
       table
   * - late-arm rejection
     - depends on the walk; only the compare in the epoch controller exists
   * - 8-kick insertion
     - an insert takes only a free slot in its two buckets or the stash and
       reports ``ST_FULL`` otherwise
   * - repair
     - ``TBL_REPAIR`` and the poison marks are not built
   * - coverage
     - the top-level tests it measures do not exist yet
   * - formal proofs
     - the properties need the top level in the formal build
   * - mutants
     - the mutant table is not drawn yet
   * - layout
     - waits for the full design to pass synthesis
