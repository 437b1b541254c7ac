Verification plan
=================

We verify Wight-ACL against one transaction-level reference model, written
from ``interface.rst`` by someone who has not read the RTL. Where the model
and the RTL disagree, the specification decides which one is fixed. Expected
values always come from the model or from an independent implementation:
scapy for parsed fields, ``zlib.crc32`` for checksums, and a plain Python
longest-prefix match for the trie. Only the hardest units get a testbench of
their own. Everything else is checked at the top level.

Every test is self-checking. It prints ``TEST PASSED`` only after all its
checks ran, prints ``TEST FAILED`` with the reason on the first mismatch,
and has a cycle watchdog. A missing input file, an unparsed line or a
time-out is a failure. Randomness comes from ``$urandom`` seeded by the
seed, and each test lists its fixed seeds. Every testbench runs in the
simulator and under Verilator, which measures coverage.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - test
     - unit
     - checks
     - state
   * - ``ram_1p``, ``ecc_ram``, ``secded``
     - memory wrappers
     - read latency, every single-bit error corrected and flagged, every
       double-bit error flagged, fakeram mapping by size
     - exists
   * - ``fifo``, ``rst_sync``, ``crc32``
     - small blocks
     - ordering, full and empty, release after two edges, CRC against zlib
     - directory only
   * - ``calendar``
     - ``wg_calendar``
     - slot map of each build, CAN rotation, the boundary-cycle rule, wait
       bound, overflow with a queue leaving in the same cycle
     - exists
   * - ``release``
     - ``wg_release``
     - exact due cycle, overrun descriptor, stale handle discarded, lost
       header at a full queue
     - exists
   * - ``hash_table``
     - ``wg_hash_table``
     - lookups in both views, the five insert cases, delete, find, protect,
       moves never hide an entry, ``ST_FULL``, uncorrectable words
     - exists
   * - ``acl_scan``, ``acl_scan_large``
     - ``wg_acl_scan``
     - lowest-index match, uncorrectable row before, at and after the
       winner, shadow-bank writes during scans
     - exists
   * - ``timebase``
     - ``wg_timebase``
     - 32.32 accumulate, increment, adjust and step timing, look-ahead equal
       to the next value, tear-free access
     - directory only
   * - ``irq``
     - ``wg_irq``
     - set, W1C, set winning over clear, level causes
     - directory only
   * - ``eth_parser``
     - ``wg_eth_parser``
     - scapy-built frames from ``dv/tests/cases``: tags, IPv4 options and
       fragments, IPv6 extension headers, truncation at every byte, runts,
       length hint
     - not written yet
   * - ``trie``
     - ``wg_trie``
     - walks against a Python longest-prefix match, fault on a clear bit,
       write protection
     - not written yet
   * - ``epoch_ctrl``
     - ``wg_epoch_ctrl``
     - flip rule at every phase, late arm in HELD and WALK, disarm against
       a flip, drain length
     - not written yet
   * - ``policer``, ``counters``, ``log``
     - later units
     - arithmetic against the model, read-modify-write forwarding, ring
       protocol
     - not written yet

Top-level tests
---------------

The top-level testbench holds Ethernet MAC models that replay scapy frames at
line rate with minimum gap, CAN XL/FD models at 1 Mbit/s arbitration, a host
model that runs the real update sequence over AXI4-Lite, a queue-manager
model that checks every descriptor's content and cycle, and a memory model
that backpressures the log ring at random. All top-level tests are not
written yet.

.. list-table::
   :header-rows: 1

   * - test
     - purpose
   * - ``top_smoke``
     - one 1G port and one CAN port end to end, every descriptor field
   * - ``top_traffic``
     - minimum-size frames on every port, scrub, host writes and a
       switchover in flight; measures the targets below
   * - ``top_regs``
     - reset values, access types, SLVERR on unmapped and read-only
       addresses, tear-free 64-bit access, read and write of one register in
       one cycle
   * - ``top_reset``
     - reset alone, in mid-traffic, and an access in the open cycle on every
       port
   * - ``top_test_lookup``
     - host test lookups in both views, across a flip
   * - ``top_step``
     - timebase steps forward and backward across a pending activation
   * - ``top_cuckoo_flip``
     - a cuckoo move during the flip
   * - ``top_ecc_winner``
     - an uncorrectable error in the row holding the winning rule
   * - ``top_log``
     - ring full, FIFO full, random backpressure, error response and
       restart
   * - ``top_policer_accuracy``
     - the policer target below

The tests of the design-review findings are listed in ``design_review.rst``
(``top_flip_sweep``, ``top_late_arm``, ``top_random_init``,
``top_frame_end``, ``top_ecc_rmw``, ``top_walk_swap``, ``top_walk_trie``,
``top_trie_capacity``, ``top_trie_protect``, ``top_policer_shared``,
``top_policer_rmw``, ``top_repair``).

Targets
-------

.. list-table::
   :header-rows: 1

   * - target
     - measured by
   * - every decision leaves exactly ``D`` cycles after its header
       completes (large 320, 160, 4160; small 192, 1088), with zero
       variation
     - the queue-manager model records the completion and descriptor
       cycles of every frame and fails on any difference from ``D``
   * - 100% of frames get a decision
     - one descriptor per header, and ``KEYQ_OVF``, ``OVERRUN`` and
       ``LOST`` read 0 at the end of ``top_traffic``
   * - the flip lands at the first boundary ``b`` with
       ``time(b) >= T``, never early and at most 16 cycles late, and no
       decision mixes epochs
     - an assertion on the epoch register and timebase, ``FLIP_TIME``
       against the model, and every descriptor compared with the model
       under the epoch active at its dispatch boundary
   * - each policer admits within 0.1% of rate times time plus burst, or
       within one maximum frame, whichever is larger
     - admitted bytes summed over 1 ms windows for rates of 1, 10, 100 and
       1,000 Mb/s, with the increment trimmed by +100 and -100 ppm

Cover points
------------

Coverage counts 90% of the RTL's lines and branches under Verilator, every
exclusion with a reason, and these cover points:

* activation time on a boundary and at each phase of a slot;
* step forward and step backward across a pending activation;
* late arm in HELD and in WALK, walk reject, disarm in HELD, WALK and ARMED;
* shadow write held in DRAIN, refused while locked;
* each of the five insert cases, ``ST_FULL``, ``ST_PROTECT``, a cuckoo move
  during a flip;
* uncorrectable word before, at and after the ACL winner, in a label, in a
  route table and in the trie; trie fault and invalid root;
* full key queue, overrun, lost header;
* orphan frame end, missing frame end, open-header timeout;
* full log FIFO, full ring, error response;
* W1C against a set, counter clear against an event, read and write of one
  register in one cycle, access in the open cycle, reset in mid-frame;
* every parse flag, zero, one and two tags, zero to three IPv6 extension
  headers, each CAN kind;
* a test lookup across a flip.

Formal and mutants
------------------

The formal build (4 ports, 8 rules) proves the lowest-index-match rule of
the scan, the calendar's wait bound, one decision per header, that host
writes never alter the active epoch, and that every decision belongs to
exactly one epoch. A bounded proof states its depth. Each property is also
written as concurrent SVA and runs in the simulator. Thirty one-line RTL
mutants, drawn once across the units and half in control logic, are kept in
one table with the test that catches each.

What was run
------------

None of the top-level tests, formal proofs, coverage or mutant runs exist
yet. The unit tests marked "exists" above are run by ``make test``.
