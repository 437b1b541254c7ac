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
seed, and each test lists its fixed seeds. Every testbench is written for
the simulator and for Verilator, which will measure coverage.

Unit tests
----------

Every unit test lives in ``dv/unit/<test>`` with its file list and, where it
draws random numbers, a ``seeds`` file (seeds 1, 2 and 3).

.. list-table::
   :header-rows: 1

   * - test
     - unit
     - checks
   * - ``ram_1p``
     - ``wg_ram_1p``
     - read latency and write-then-read on several sizes, flops and macro
       tiling
   * - ``secded``, ``ecc_ram``
     - SECDED wrappers
     - every single-bit error corrected and flagged, double-bit errors
       flagged, over a list of widths
   * - ``fifo``, ``rst_sync``, ``crc32``, ``irq``
     - small blocks
     - FIFO order, full and empty against a queue model; reset asserted at
       once and released after two edges at random instants; CRC-32
       against zlib vectors; interrupt set, W1C and set winning over clear
   * - ``timebase``
     - ``wg_timebase``
     - accumulation, increment, adjust and step timing against a 96-bit
       model, look-ahead equal to the next value
   * - ``eth_parser``
     - ``wg_eth_parser``
     - 1,189 scapy-built frames with scapy's fields (tags, IPv4 options
       and fragments, IPv6 extension headers, cuts at many lengths, runts,
       length hint), back to back and with random gaps and junk outside
       ``tkeep``
   * - ``can_keygen``
     - ``wg_can_keygen``
     - random records on every CAN port against a model of the request
   * - ``calendar``
     - ``wg_calendar``
     - slot map of each build, CAN rotation, the boundary-cycle rule, the
       wait bound, full queues with the head leaving in the same cycle,
       test lookups in spare slots
   * - ``release``
     - ``wg_release``
     - exact due cycle, results before and at due, overrun descriptor of
       the due cycle's epoch, stale handles discarded, lost headers at a
       full queue
   * - ``hash_table``
     - ``wg_hash_table``
     - lookups in both views against a view model, the insert cases,
       delete, find, SYNC, slot reads, ``ST_FULL``, ECC events of lookups
       and scrub, uncorrectable words kept through scrub and SYNC, small
       and large builds
   * - ``hash_cuckoo``
     - ``wg_hash_table`` kick paths
     - inserts that need kicks, a path that revisits a slot, an
       uncorrectable word on a path, reset during moves, a full table;
       lookups checked during every move
   * - ``acl_scan``, ``acl_scan_large``
     - ``wg_acl_scan``
     - lowest-index match, boot image, uncorrectable rows before, at and
       after the winner, scrub, SYNC, write protection, writes during
       scans, flips (small build; the large build runs one short pass)
   * - ``trie``, ``trie_large``
     - ``wg_trie``
     - walks against a Python longest-prefix match on random, vehicle and
       worst-case capacity sets, faults on a clear bit, write protection,
       uncorrectable words in lookups and commands, repair refused
       (``trie_large`` runs the capacity set of the large build)

The epoch controller, resolve, lookup control and host port have no
testbench of their own and are checked at the top level.

Top-level tests
---------------

The top-level harness (``dv/top``) holds Ethernet MAC models that replay
scapy frames at minimum gap, CAN models, a host model that runs the real
update sequence over AXI4-Lite, and a queue-manager model that checks every
descriptor's content and cycle against the reference model
(``dv/model``). These tests are being written:

.. list-table::
   :header-rows: 1

   * - test
     - purpose
   * - ``top_smoke``
     - directed: program, arm, flip, then every descriptor field and cycle
   * - ``top_e2e``
     - one 1G port and one CAN port end to end on the small build
   * - ``top_all_ports``
     - minimum-size frames on every port of the large build with shadow
       writes running
   * - ``top_flip_sweep``
     - sixteen activations, one at each cycle position of a slot, under
       traffic; never early and at most 16 cycles late
   * - ``top_protect``
     - writes that would touch the active view or the locked shadow are
       refused
   * - ``top_random_init``
     - decisions from a random initial state before the first activation
   * - ``top_reset``
     - reset in mid-traffic and accesses in the open cycle

Still planned: ``top_regs`` (reset values, access types, SLVERR, tear-free
access), ``top_test_lookup``, ``top_step`` (timebase steps across a pending
activation), ``top_cuckoo_flip``, ``top_ecc_winner``, ``top_log`` and
``top_policer_accuracy``. The last two wait for their units.

The planned tests of the design-review findings are listed in
``design_review.rst`` (``top_late_arm``, ``top_frame_end``,
``top_ecc_rmw``, ``top_walk_swap``, ``top_walk_trie``,
``top_policer_shared``, ``top_policer_rmw``, ``top_repair``).

Protocol model counterexamples
------------------------------

``make model`` runs the two protocol models and then each model once with
one decision turned off, which must give a counterexample. Each
counterexample has a directed test through ``wg_top`` on the small build,
or a unit test where the case lies within one unit. Expected checksums are
computed in the testbench from the checksum rules, so the boot image and a
few label entries need no case file.

.. list-table::
   :header-rows: 1

   * - test
     - counterexample
     - checks
   * - ``cex_arm_engine``
     - E1, H4
     - an insert and a delete whose ``CMD_GO`` is taken just before the arm;
       the arm waits for the response and the walk covers the final
       content, or rejects with the label table's bit; an insert in WALK is
       refused
   * - ``cex_rearm``
     - E2
     - arm, disarm at 46 positions of the walk and arm again at once, with
       the shadow kept, given a new default action or missing a label; the
       new walk's ``WALK_CRC`` and verdict; an arm after a late reject
   * - ``cex_drain_hold``
     - E3, E4
     - a default action written two cycles after the flip is answered at
       ``b + 54`` with the state DRAIN until then, and the test lookup
       dispatched at ``b - 16`` still decides with the old action
   * - ``epoch_ctrl``, ``hash_cuckoo``, ``hash_table``, ``walk_top``
     - E1, E4, H1, H2, H3, H4
     - HELD waits for busy engines and DRAIN length against the model; the
       revisit path and lookups during every move; inserts with scrub
       running; an insert refused while armed

Each of these tests was run on a copy of the RTL with one decision undone.
``cex_drain_hold`` fails with writes not held in DRAIN and with DRAIN 52 or
36 cycles long. ``hash_cuckoo`` fails when the search may reuse a slot of
its own path. ``cex_rearm`` fails when
a hashed table does not restart a running walk, and on seeds 1 and 3 when
it feeds the step in flight of the abandoned walk into the new one.
``epoch_ctrl`` fails when HELD does not wait for the engines, which
``cex_arm_engine`` alone does not catch, because the host port answers
``CMD_GO`` only after the table's response and the table finishes its
command before it starts its walk. No such copy was made for H2 and H3. The
moves check that their target is free, so a forward path stops with
``ST_UE``, and a scrub step cannot be split without a second write port.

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

The unit tests above were run in the simulator on their seeds. All passed
except ``hash_table``, which did not build in that run because its file
list lacked the kick-path engine that the hashed table now instantiates.
Of the top-level tests, ``top_smoke`` and ``top_random_init`` passed, and
``top_flip_sweep``, ``top_protect`` and ``top_reset`` passed on some seeds
and failed on others. ``top_e2e`` failed on every seed at a trie node
read-back, and ``top_all_ports`` was not run. These failures are open.

Not run yet: coverage, the formal proofs in CI, the mutant runs, the
netlist checks and layout.
