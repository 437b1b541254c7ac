Known issues
============

Features not built yet
----------------------

.. list-table::
   :header-rows: 1

   * - feature
     - reason
   * - policers
     - later in the build order. The ``police`` bit has no effect,
       ``policer_exceed`` is never set, and a command to table 7 answers
       SLVERR with ``ST_BAD_INDEX``
   * - rule counters
     - later in the build order. A command to table 8 answers SLVERR with
       ``ST_BAD_INDEX``
   * - frame-end handling and the open-header timeout
     - they serve only policers and counters, which come first. Frame-end
       pulses are ignored, ``FE_ORPHAN`` and ``FE_MISSING`` read 0, and
       ``MAX_FRAME`` and ``HDR_TIMEOUT`` are stored only
   * - log engine
     - later in the build order. The AXI4 master stays idle and accepts
       every response. The ``LOG`` registers are storage with their SLVERR
       rules, ``LOG_HEAD``, ``LOG_STATUS`` and ``LOG_OVF`` read 0, and the
       three log interrupts are never raised
   * - repair
     - Repair with a per-view poison flag is not built; the host's repair
       command is refused

Departures from the specification or the requirements
-----------------------------------------------------

.. list-table::
   :header-rows: 1

   * - issue
     - reason
   * - the stash of each hashed table is four entries of flops without
       SECDED, although the requirements ask for SECDED on all table
       memories
     - four entries are far below the size of a RAM, so the stash is kept
       in flops, which the SECDED wrappers do not cover. A stash upset is
       neither corrected nor reported
   * - ECC events read by a host test lookup are counted in ``ECC_CORR``
       and ``ECC_UNCORR`` and raise the ECC interrupts, although a test
       lookup must change no counter
     - the tables do not know which lookups are test lookups
   * - ``length_hint`` of a 128-byte IPv4 or IPv6 snoop wraps modulo
       65536 instead of saturating at 65535
     - the parser adds the length field, the L2 header and the FCS in 16
       bits without a saturation step. Only length fields near 65535 are
       affected
   * - a cuckoo move writes the entry's new place and frees its old place
       in one cycle, where the requirements describe the new place being
       written before the old one is cleared
     - the two places are in different ways, which a lookup reads in one
       cycle, so a lookup still finds the entry exactly once. This
       departs from the wording only, and the requirement that no lookup
       misses a present entry is kept

Verification not run yet
------------------------

.. list-table::
   :header-rows: 1

   * - item
     - reason
   * - coverage
     - the top-level tests that it measures are still being written
   * - formal proofs in CI
     - the properties need the top level in the formal build
   * - layout
     - waits for the full design to pass synthesis
