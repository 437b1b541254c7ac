Microarchitecture
=================

Wight-ACL is one clock domain (``clk_i``, 400 MHz) with one active-low
asynchronous reset. All lookups share a single pipeline that a calendar
time-slices into slots of 16 cycles. Every table is seen through an epoch
view, so the policy switch is a one-cycle change of the epoch register at a
slot boundary. This note fixes the units, the signals between them and the
cycle at which each lookup touches each RAM. What the block shows at its
ports and registers is in ``interface.rst``.

All shared types, widths, build parameters and pipeline offsets are in
``rtl/wg_pkg.sv``. Every unit takes ``parameter wg_pkg::build_e Build`` and
derives its sizes from ``wg_pkg::build_cfg(Build)``. Field widths in structs
are those of the large build in every build, so a struct never changes with
the build. The stored words of the trie are the exception, because their
index fields follow the build (see ``wg_trie``).

Builds
------

.. list-table::
   :header-rows: 1

   * - parameter
     - large
     - small
     - formal
   * - 1G ports
     - 8 (0-7)
     - 4 (0-3)
     - 2 (0-1)
   * - 2.5G ports
     - 2 (8-9)
     - 0
     - 0
   * - CAN ports
     - 16 (10-25)
     - 8 (4-11)
     - 2 (2-3)
   * - calendar slots
     - 16
     - 8
     - 4
   * - ACL lanes x rows
     - 16 x 16
     - 4 x 16
     - 1 x 8
   * - buckets per way, label and FDB tables
     - 512
     - 128
     - 4
   * - buckets per way, CAN route table
     - 1024
     - 128
     - 4
   * - trie nodes, entries, results
     - 8192, 32768, 2048
     - 2048, 8192, 512
     - 64, 256, 32
   * - policers and rule counters
     - 256
     - 64
     - 4
   * - fixed delay D, 1G / 2.5G / CAN (cycles)
     - 320 / 160 / 4160
     - 192 / - / 1088
     - 128 / - / 192

The hashed tables and the trie pools are sized for two disjoint full rated
sets, one in each view. An update can replace the whole policy in one
activation, so a policy never has to be split across two flips.

Lookup timeline
---------------

Cycle t0 is the dispatch cycle of a lookup: the first cycle of its slot, in
which the calendar presents ``disp_valid_o``. Every unit meets its latency
exactly, whatever the data. The constants are in ``wg_pkg``.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t0
     - dispatch with epoch tag; trie start (``OfsTrieStart``); label tables take
       the source keys, FDB and CAN route take their keys one cycle later
   * - t0+1
     - label tables take the destination keys (``OfsHashDst``)
   * - t0+5, t0+6
     - hashed results registered (``HashLat`` = 5)
   * - t0+6
     - ACL key assembled from request fields and four labels (``OfsAclKey``)
   * - t0+7
     - ACL scan start (``OfsAclStart``)
   * - t0+35
     - ACL result registered (``AclLat`` = 28)
   * - t0+44
     - trie result registered (``TrieLat`` = 44)
   * - t0+36
     - policer check presented (``OfsPolCheck``)
   * - t0+45
     - policer check confirmed or cancelled by resolve (``OfsPolCommit``)
   * - t0+50
     - policer outcome registered (``OfsPolResult``)
   * - t0+52
     - release entry and decision written by resolve (``LookupLat`` = 52)

A unit that reads a RAM for one lookup does so at offsets that are distinct
modulo 16, so lookups 16 cycles apart never meet on a RAM, and the cycles left
free for maintenance are the same in every slot.

RAM read offsets
~~~~~~~~~~~~~~~~

The table below lists every RAM that a lookup reads, the read offsets from
its unit's start, the same offsets from the dispatch cycle t0, and their
phases (offset modulo 16). A read is the cycle in which the RAM request is
presented. The trie offsets are those of an IPv6 walk (levels k = 0 to 7),
and an IPv4 walk uses the first four of each.

.. list-table::
   :header-rows: 1

   * - RAM
     - offsets from the unit's start
     - offsets from t0
     - phases
   * - label tables 1-3, 8 entry RAMs each
     - t+2 (lookup presented in t)
     - t0+2 (source key), t0+3 (destination key)
     - 2, 3
   * - L2 FDB and CAN route, 8 entry RAMs each
     - t+2
     - t0+3
     - 3
   * - ACL lane RAM (one per lane)
     - t+1 to t+16 (row r at t+1+r)
     - t0+8 to t0+23
     - all 16
   * - ACL action RAM (one per bank)
     - t+21
     - t0+28
     - 12
   * - trie node RAM
     - t+1+5k
     - t0+1, 6, 11, 16, 21, 26, 31, 36
     - 1, 6, 11, 0, 5, 10, 15, 4
   * - trie entry RAM
     - t+4+5k
     - t0+4, 9, 14, 19, 24, 29, 34, 39
     - 4, 9, 14, 3, 8, 13, 2, 7
   * - trie result RAM
     - t+41
     - t0+41
     - 9

The phases are distinct for every RAM, so the check above holds in the
large build. The ACL lane RAMs are read in every phase of a slot that runs
a scan, so their maintenance uses the slots without one (the spare slot and
port slots whose queue was empty). The small build reads its lanes at the
same offsets, and the formal build (8 rows) at t0+8 to t0+15.

Macro mapping
~~~~~~~~~~~~~

With ``WG_FAKERAM`` defined, ``wg_ram_1p`` builds every array over 4,096
bits from one ASAP7 fakeram macro type, tiled in columns (width) and rows
(depth). It picks the type of least placed area, counting a 2 um halo on
every side of each tile, with the first type of the catalog winning a tie.
The stored width includes the SECDED check bits of ``wg_ecc_ram``. The
mapping of the large build is:

.. list-table::
   :header-rows: 1

   * - RAM
     - data + check bits x words
     - macro
     - tiles per RAM
     - RAMs
     - tiles
   * - MAC+VLAN labels, entry RAM
     - 72 + 8 x 512
     - 256x32
     - 3 x 2
     - 8
     - 48
   * - IPv4 labels, entry RAM
     - 44 + 7 x 512
     - 256x64
     - 1 x 2
     - 8
     - 16
   * - IPv6 labels, entry RAM
     - 140 + 9 x 512
     - 256x32
     - 5 x 2
     - 8
     - 80
   * - L2 FDB, entry RAM
     - 107 + 8 x 512
     - 256x128
     - 1 x 2
     - 8
     - 16
   * - CAN route, entry RAM
     - 82 + 8 x 1024
     - 256x32
     - 3 x 4
     - 8
     - 96
   * - ACL lane
     - 257 + 10 x 32
     - 32x46
     - 6 x 1
     - 16
     - 96
   * - ACL action
     - 32 + 7 x 256
     - 256x64
     - 1 x 1
     - 2
     - 2
   * - trie node
     - 275 + 10 x 8192
     - 2048x39
     - 8 x 4
     - 1
     - 32
   * - trie entry
     - 30 + 7 x 32768
     - 2048x39
     - 1 x 16
     - 1
     - 16
   * - trie result
     - 47 + 7 x 2048
     - 256x64
     - 1 x 8
     - 1
     - 8

The large build holds 410 macro tiles. The hashed stash, the trie roots and
the globals are flops. Each stash entry is stored with its SECDED check
bits. A lookup samples the stash code words in its RAM read cycle, decodes
them in the next cycle and compares them beside the RAM words, so the stash
path has the depth of a RAM read and the lookup latency stays the same.

Units and their signals
-----------------------

Common to every unit: ``clk_i``, ``rst_ni`` (already synchronized) and the
``Build`` parameter. Arrays of ports are packed, index 0 first. A pulse is
high for one cycle.

Memory wrappers
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
   * - ``wg_ram_1p``
     - ``Width``, ``Depth``
     - ``req_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``; read data in
       the cycle after the request; arrays over 4,096 bits map to ASAP7
       fakeram macros when ``WG_FAKERAM`` is defined, otherwise the array
       ``mem`` is the storage
   * - ``wg_secded_enc``
     - ``DataW``
     - ``data_i``, ``code_o`` (Hsiao SECDED, data in the low bits)
   * - ``wg_secded_dec``
     - ``DataW``
     - ``code_i``, ``data_o`` (corrected), ``single_o``, ``double_o``
   * - ``wg_ecc_ram``
     - ``DataW``, ``Depth``
     - as ``wg_ram_1p`` plus ``single_o`` and ``double_o``; corrected read
       data and flags registered ``EccLat`` = 2 cycles after the request;
       flags are pulses valid only with a read
   * - ``wg_fifo``
     - ``Width``, ``Depth``
     - ``push_valid_i``, ``push_ready_o``, ``push_data_i``, ``pop_valid_o``,
       ``pop_ready_i``, ``pop_data_o``, ``level_o``
   * - ``wg_rst_sync``
     -
     - ``rst_ni`` (asynchronous), ``rst_no`` (asserted at once, released
       after two clock edges)
   * - ``wg_crc32``
     - ``Bytes``
     - ``crc_i``, ``data_i``, ``crc_o``; combinational; ``data_i[7:0]`` is
       the first byte; the state is the reflected zlib register, so a
       checksum is ``~crc`` after starting from ``32'hFFFFFFFF``

No memory content survives reset in the design's reasoning. Every table
initializes its own RAMs after reset and raises ``init_done_o``; the top ANDs
them and opens the ports.

Front end
~~~~~~~~~

``wg_eth_parser`` (parameter ``Port``, one per Ethernet port)

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``open_i``
     - in
     - block out of reset and initialized; ``s_tready_o`` equals it
   * - ``s_tdata_i[63:0]``, ``s_tkeep_i[7:0]``, ``s_tlast_i``, ``s_tvalid_i``, ``s_tready_o``
     - in/out
     - header snoop, byte 0 of the frame in ``tdata[7:0]``
   * - ``hdr_done_o``
     - out
     - pulse in the completion cycle (beat with ``tlast`` accepted)
   * - ``alloc_ok_i``, ``alloc_handle_i``
     - in
     - release entry for this header, sampled in the completion cycle
   * - ``req_valid_o``, ``req_o`` (``lookup_req_t``)
     - out
     - exactly ``ParserLat`` cycles after completion, only if ``alloc_ok_i``
       was high

The snoop carries the frame from the destination MAC without FCS, cut after
128 bytes. A snoop shorter than 128 bytes is the whole frame, and the parser
sets ``length_exact`` with ``length_hint`` = snoop bytes + 4.

While the snoop streams in, the parser keeps its first 62 bytes (two tags and
the IPv6 fixed header) and captures four more 32-bit words: the start of the
first and of the second extension header, the L4 ports and the TCP flags.
The position of each word is computed from the headers captured before it.
The five stages of ``wg_eth_parser_finish`` then decode the fields. Stage 2
decides which extension headers are walked, and stage 4 applies the cuts.

A non-first fragment header ends the walk in stage 2. The words captured
behind it hold fragment data, so they are never used for ``ip_proto``, the
fragment bits, the L4 fields, ``truncated`` or ``beyond_window``.

``wg_can_keygen`` (all CAN ports in one unit)

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``open_i``
     - in
     - every ``rec_ready_o`` bit equals it
   * - ``rec_valid_i[NumCan]``, ``rec_ready_o[NumCan]``, ``rec_i[NumCan]`` (``can_fields_t``)
     - in/out
     - one record per frame
   * - ``hdr_done_o[NumCan]``
     - out
     - pulse in the accept cycle
   * - ``alloc_ok_i[NumCan]``, ``alloc_handle_i[NumCan]``
     - in
     - sampled in the accept cycle
   * - ``req_valid_o[NumCan]``, ``req_o[NumCan]``
     - out
     - exactly ``CanKeyLat`` cycles after accept

Calendar
~~~~~~~~

``wg_calendar``

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``req_valid_i[NumPorts]``, ``req_i[NumPorts]``
     - in
     - key-queue writes from the front end
   * - ``epoch_i``
     - in
     - epoch register
   * - ``test_valid_i``, ``test_req_i``, ``test_view_i``, ``test_take_o``
     - in/out
     - host test lookup; taken (pulse) at the boundary of a spare slot
   * - ``phase_o[3:0]``, ``slot_o[3:0]``
     - out
     - cycle within the slot (0 = boundary) and slot number of the current
       cycle
   * - ``disp_valid_o``, ``disp_req_o``, ``disp_epoch_o``, ``disp_test_o``
     - out
     - valid only in a boundary cycle; ``disp_epoch_o`` is ``epoch_i`` of that
       cycle, or ``test_view_i`` for a test lookup
   * - ``overflow_o[NumPorts]``
     - out
     - pulse when a key arrives at a full queue; the key is dropped

A key written in the boundary cycle itself waits for the next occurrence of
its slot. The CAN slot serves CAN port ``k mod NumCan`` (counted from the first
CAN port) on its k-th occurrence since reset, whether or not that port has a
key. The owner of each boundary is registered in the cycle before it, so the
key select of the dispatch does not wait on the slot decode.

Release line
~~~~~~~~~~~~

``wg_release``

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``open_i``
     - in
     - no allocation while low
   * - ``hdr_done_i[NumPorts]``
     - in
     - allocates the tail entry of the port's queue with due = now + D
   * - ``alloc_ok_o[NumPorts]``, ``alloc_handle_o[NumPorts]``
     - out
     - an entry is free, and the tail handle; valid in every cycle. A handle is
       the entry index (low ``EntryW`` bits) and the entry's allocation
       count modulo 4, so a late result for an entry that has since been
       reused is recognized and discarded
   * - ``wr_valid_i``, ``wr_i`` (``release_wr_t``)
     - in
     - result of a lookup, written into its entry
   * - ``wr_taken_o``
     - out
     - the result of this cycle was stored; a late or stale one is not,
       and the log makes no record for it
   * - ``epoch_i``, ``globals_i[2]`` (``globals_t``)
     - in
     - active epoch and per-epoch globals for overrun decisions
   * - ``desc_valid_o[NumPorts]``, ``desc_o[NumPorts]``
     - out
     - decision, exactly at due
   * - ``overrun_o[NumPorts]``, ``lost_o[NumPorts]``
     - out
     - pulses: result missing at due, and header that found the queue full

``desc_valid_o`` and ``desc_o`` leave flops. Each queue loads its output
register in the cycle before due, with the result or, when none was
written, the overrun descriptor of the epoch of that cycle, which the
release line keeps registered for both views.

The entry leaves the queue's count when its output register is loaded, but
it stays taken through its due cycle and is free from the cycle after.
``alloc_ok_o`` is low while four entries are counted, and also while three
are and ``desc_valid_o`` is high, because the tail is then the entry whose
descriptor is leaving.

Tables
~~~~~~

Every table has the same command port, driven by the host register file:
``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i`` (``tbl_cmd_t``), ``rsp_valid_o``,
``rsp_o`` (``tbl_rsp_t``). ``cmd_ready_o`` is high when the table's
maintenance sequencer can take a command; exactly one response pulse follows
every accepted command. Every table also has ``epoch_i`` (the active epoch,
for write protection), ``init_done_o``, the pulses ``ecc_corr_o`` and
``ecc_uncorr_o``, and ``ue_evt_valid_o`` with ``ue_evt_o`` (``ue_loc_t``),
a pulse for each uncorrectable word that scrub, the walk or a command reads.
The ACL and the trie raise it in the cycle after the word's read data.

``wg_hash_table`` (parameters ``KeyW``, ``ResW``, ``Buckets``)

The table holds the lookup pipeline (``wg_hash_lookup``), the RAMs and the
maintenance sequencer ``wg_hash_maint``. The sequencer runs one job at a
time and uses ``wg_hash_plan`` (match stage and decision of a step),
``wg_hash_walk`` (checksum walk), ``wg_hash_stash`` (stash flops with their
check bits), ``wg_hash_report`` (uncorrectable-word reports) and
``wg_hash_cuckoo`` (kick search and moves).


* Lookup: ``lkp_valid_i``, ``lkp_key_i``, ``lkp_epoch_i`` in cycle t;
  ``res_valid_o`` and ``res_o`` (``hash_res_t``) in t + ``HashLat``.
* Command data: ``data[127:0]`` key, ``data[191:128]`` result, zero-extended.
  ``TBL_READ`` takes a slot index (way 0 buckets, way 1 buckets, then the
  stash, four entries a bucket) and returns key, result,
  ``data[192]``/``data[193]`` as the view 0 and view 1 bits and
  ``data[194]``/``data[195]`` as the view 0 and view 1 poison bits.
* ``ue_evt_valid_o`` and ``ue_evt_o`` (``ue_loc_t``, target 0, slot index)
  report the uncorrectable words of a maintenance read one a cycle, after
  its decision or, for a read of the kick engine, as its data arrives. No
  RAM cycle is granted to maintenance while reports are out, and the
  sequencer holds in its next-step state until the last one is out, so a
  report always names the buckets of its own read.
* A stored entry is {poison bits, view bits, result, key}, so a bucket
  word is ``KeyW + ResW + 4`` bits before its check bits. The poison bits
  are written only by ``TBL_REPAIR``, by SYNC and by command writes of the
  shadow view, which clear the shadow view's bit.

``wg_acl_scan``

* Lookup: ``start_i``, ``key_i`` (``acl_key_t``) and ``start_epoch_i``
  (the lookup's epoch tag) in cycle t; ``res_valid_o``, ``res_o``
  (``acl_res_t``) in t + ``AclLat``. ``epoch_i`` is the active epoch and
  serves write protection only.
* Result: a match gives ``hit``, the rule and its action. A forced safe hit
  (an uncorrectable row before every match) gives ``hit``, ``safe``, the
  row's rule index and action 0. No match gives all zeros.
* After every change of ``epoch_i`` no maintenance access starts for
  ``AclLat`` cycles, because lookups of the old epoch still read the bank
  that has just become the shadow.
* Command targets: 0 rule row (``data[127:0]`` value, ``data[255:128]`` mask,
  ``data[256]`` rule valid), 1 action word (``data[31:0]``). ``index`` is the
  rule number. Writes and repairs go into the shadow bank.
* Lane maintenance uses the slots in which no scan runs.
* Parts: ``wg_acl_best`` (compare and running best), ``wg_acl_maint`` (init,
  commands, SYNC and scrub) and ``wg_acl_checksum`` (the walk of the shadow
  bank, which reads in the sequencer's free cycles).

``wg_trie``

* Lookup: ``start_i``, ``family_i`` (0 IPv4, 1 IPv6), ``addr_i[127:0]``
  (IPv4 in the low 32 bits, IPv6 walks bits 127 to 64) and
  ``start_epoch_i`` (the lookup's epoch tag) in cycle t; ``res_valid_o``,
  ``res_o`` (``trie_res_t``) in t + ``TrieLat``. ``epoch_i`` is the active
  epoch and serves write protection only. A miss gives route 0.
* Node record: 256-bit run bitmap, entry base, one membership bit per view.
  Bit 0 of the bitmap is always set. The entry of key byte k is at
  base + popcount(bitmap[k:0]) - 1.
* Entry record: child valid, child node, result valid, result index, one
  membership bit per view. The result index is that of the longest prefix
  covering this slot at this level, so the last result seen on the walk
  wins.
* Result record: ``route_res_t`` and one membership bit per view.
* Every record also holds one repair mark per view, above the membership
  bits and inside the SECDED word. The lookup pipeline reads a word marked
  for its tag like an uncorrectable one, in the same stage, so the marks
  add no latency.
* The node, entry and result layouts and their widths are declared once,
  in the class ``trie_words`` of ``rtl/wg_trie_pkg.sv``, which each part
  specializes with its own ``Build``.
* Roots: one node per family and view; only the shadow roots are written.
* Command targets: 0 node, 1 entry, 2 result, 3 root.
* Scrub walks every word of the node, entry and result RAMs.
* Parts: ``wg_trie_walk`` (the lookup pipeline), ``wg_trie_maint`` (init,
  commands, SYNC and scrub, one word at a time), ``wg_trie_decide`` (what a
  command, SYNC or scrub writes back into the word it read, with the
  protection and repair rules), ``wg_trie_image`` (command images to stored
  words and back) and ``wg_trie_checksum`` (the walk of the shadow view).

Lookup control
~~~~~~~~~~~~~~

``wg_lookup_ctl`` takes the dispatch (``disp_valid_i``, ``disp_req_i``,
``disp_epoch_i``, ``disp_test_i``) and issues each lookup to the tables at
the offsets of the timeline above: label keys at t0 and t0+1, FDB or CAN
route key at t0+1, trie start at t0 for frames routed by the trie, ACL
start at t0+7. It chooses the route table of each frame, assembles the ACL
key from the request fields and the four labels, and gathers the ``ue``
flags of the hashed reads. Every slot in flight keeps its own context
(request, epoch tag, test flag, labels, route result), which shifts by one
at each boundary, so the lookups of consecutive slots never share state.
The context reaches ``wg_resolve`` with the trie result at t0 +
``TrieLat``.

Resolve and state
~~~~~~~~~~~~~~~~~

``wg_resolve`` receives the dispatch (request, epoch tag, test flag) at t0,
the hashed results, the ACL result and the trie result at their offsets, and
the per-epoch ``globals_i[2]``. It writes ``release_wr_t`` in t0 + 52, or the
host test result register for a test lookup.

``wg_timebase`` holds 64-bit nanoseconds with 32 fractional bits, the
increment, adjust and step, and gives ``time_o`` and the registered
look-ahead ``time_next_o`` (the value ``time_o`` will have in the next cycle).

``wg_epoch_ctrl`` owns the epoch register. In the cycle before a boundary
(``phase_o`` = 15) it compares ``time_next_o`` with the activation time and,
when armed, toggles the register so the lookup dispatched at the boundary
carries the new epoch. An arm first enters HELD, which locks the shadow and
lasts until no host table command is in flight. Scrub keeps a table's
``cmd_ready_o`` low for a few cycles at a time and never blocks a command,
so HELD does not wait for the ready lines. HELD then starts the walk.

Host port
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``wg_host_regs``
     - AXI4-Lite slave, connects the parts below and gathers the interrupt
       causes
   * - ``wg_host_write_channel``
     - takes ``AW`` and ``W`` independently, holds a write in DRAIN, and
       gives the write response
   * - ``wg_host_write_decode``
     - access types and SLVERR rules for the response, and the write
       enables of every register group
   * - ``wg_host_control``
     - epoch, timebase and control registers, the epoch outcome, the flip
       time and the CAN index
   * - ``wg_host_read``
     - read channel and read multiplexer, tear-free 64-bit reads
   * - ``wg_host_cmd``
     - ``CMD_*`` registers, one table command at a time, the lock check,
       the label check of inserts, and the SYNC fan-out to every table
   * - ``wg_host_globals``
     - both banks of ``globals_t``; writes go to the shadow bank, SYNC
       copies the active bank into it
   * - ``wg_host_test``
     - ``TEST_*`` registers; hands the request to the calendar's spare slot
       and stores the result
   * - ``wg_host_counters``
     - saturating event counters per port and per table, and ``FE_FCS``
   * - ``wg_host_log``
     - ``LOG_*`` registers, ``LOG_OVF`` and the three log interrupts
   * - ``wg_irq``
     - interrupt status, enable and the level lines

The address map and the access type of every address are in
``wg_host_pkg``, which the write decode and the read multiplexer share.

The write enables do not wait for the full access decode. Each enable
checks the strobes, the address of its own registers and only the rules
that can refuse a write there (the lock and DRAIN for shadow registers, the
epoch state for ARM and SYNC, the ring rules for the log). The write address
thus reaches a register file through one compare, which keeps the path from
``s_axil_awaddr_i`` into ``TEST_REQ`` and the other register files short.
The full decode only sets the response, and assertions in
``wg_host_write_decode`` compare every enable with it.

The command engine answers an insert of label 0 into a label table (tables
1-3, result bits [135:128]) itself, so the label tables need no check of
their own. The check follows the op, table and lock checks and is made in
the cycle in which the ``CMD_GO`` is performed, after DRAIN for a held
write. Such a command reaches no table. In the next cycle the engine sets
``DONE`` with ``ST_BAD_INDEX``, clears the response words, pulses
``IRQ_CMD_DONE`` and answers the write with OKAY, as a table answer would.
Every other command keeps its path and timing.

Every interrupt cause has a source of its own, and none is merged with
another:

.. list-table::
   :header-rows: 1

   * - cause
     - source
   * - ``IRQ_ACTIVATED``, ``IRQ_ARM_REJECT``
     - ``activated_o`` and ``reject_o`` of ``wg_epoch_ctrl``
   * - ``IRQ_ECC_CORR``, ``IRQ_ECC_UNCORR``
     - the OR of the tables' ``ecc_corr_o`` and ``ecc_uncorr_o``
   * - ``IRQ_LOG_PEND``
     - level, ``LOG_HEAD`` not equal to ``LOG_TAIL``, from ``wg_host_log``
   * - ``IRQ_LOG_OVF``, ``IRQ_LOG_BUSERR``
     - the summed drops and the stopping error response, from
       ``wg_host_log``
   * - ``IRQ_DEC_FAULT``
     - the OR of the release line's ``overrun_o`` and ``lost_o``
   * - ``IRQ_CMD_DONE``
     - command response, test result or the end of SYNC
   * - ``IRQ_TIMER``
     - level, the timebase compare

Policers, frame ends and rule counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A policer check rides the lookup pipeline. Lookup control presents it in
t0 + ``OfsPolCheck`` (36), the cycle after the ACL result, for a traffic
lookup whose action permits and polices and that has met no uncorrectable
word so far. The trie's result comes later, so resolve confirms or cancels
the check in t0 + ``OfsPolCommit`` (45). The policer registers its outcome
in t0 + ``OfsPolResult`` (50), and resolve merges it into the release write
of t0 + 52. A decision that turns safe is never policed.

``wg_policer`` holds the configuration of both views in one banked SECDED
RAM and the shared state (tokens, reserved bytes, last update) in another.
One read-modify-write pipeline serves checks, frame-end charges, closes,
the background sweep, host state reads and repairs, with forwarding between
operations on one policer, so no operation is dropped or waits on another.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``epoch_i``, ``time_i[63:0]``
     - in
     - active epoch and timebase (integer ns)
   * - ``chk_valid_i``, ``chk_i`` (``pol_check_t``)
     - in
     - check in t0 + 36, at most one per slot
   * - ``chk_commit_i``
     - in
     - t0 + 45 of a check: 1 applies it, 0 cancels it (refill only)
   * - ``res_valid_o``, ``res_o`` (``pol_result_t``)
     - out
     - t0 + 50 of every check; ``cfg_ue`` makes the decision safe and the
       check changes nothing
   * - ``chg_valid_i``, ``chg_ready_o``, ``chg_i`` (``pol_charge_t``)
     - in/out
     - frame-end charge or close, taken when both are high
   * - command port, table 7
     - in/out
     - as every table, with ``scrub_en_i``, the walk ports (checksum 7),
       ``init_done_o``, ``ecc_corr_o``, ``ecc_uncorr_o`` and
       ``ue_evt_valid_o``, ``ue_evt_o`` (``ue_loc_t``)

The pipeline (``wg_policer_pipe``) reads the configuration word (address
``{view, policer}``) and the 160-bit state word of an operation in the same
cycle s0 and writes the state word back in s9. An operation issues only
when no other issued in the cycle before and none in the cycle nine earlier,
so the state RAM's one port serves both the read and the write, and two
operations of one policer are always at least two cycles apart. That
leaves two cycles for the token loop of s7 and s8.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - s0
     - both RAMs read
   * - s1
     - last update and error state of the youngest older operation of the
       same policer still in flight (s3 to s9) selected
   * - s2
     - words corrected; flags (writes, empty bucket, refill) fixed; capped
       elapsed time from a 32-bit subtract and high-word compares
   * - s3 to s6
     - rate x elapsed as four partial products (16 x 16 and 16 x 9 bits)
       summed over three stages
   * - s7
     - low token word plus product; the high word and its differences from
       the burst, the reservation and the byte count, without the carry
   * - s8
     - carry added; burst limit, admit, byte and reservation updates
   * - s9
     - state word written; check outcome and host reply handed on
   * - s1 to s7
     - a stage takes the bucket of an operation of the same policer that
       writes in this cycle, because it read the RAM before that write

A check is held from t0 + 36 and issues in t0 + 38, or in t0 + 39 when a
state write takes t0 + 38. Its s8 therefore falls after the commit of
t0 + 45, which is registered, and the outcome is held until t0 + 50. No
other operation issues while a check waits. Charges and closes enter a
FIFO of 8 and issue when nothing of higher priority does (check, host state
access, sweep). The sweep refills one policer every 64 cycles, which covers
256 policers in 41 us, far inside 2^20 ns. In the ``policer`` unit test a
burst of 26 charges in consecutive cycles drains in 56 cycles, with
``chg_ready_o`` low for at most three cycles in a row.

``wg_policer_maint`` writes the boot image, then serves host commands, SYNC,
the checksum walk and scrub of both configuration banks, one word at a time
in cycles without a pipeline read. Host state reads and repairs go through
the pipeline.

``wg_frame_end`` keeps the open-header flag of every Ethernet port and one
record per release entry. A record learns its outcome from the decision
(``decision_t``) written beside its release entry, or learns that it has
none from an overrun, and its end from a frame end, the next header or the
timeout. Once both are known it sends one charge or close to the policer
and one update to the rule counters, each through a round-robin arbiter
over the ports.

A frame end with ``fe_fcs_ok_i`` low ends its record as a close does. The
record keeps its frame end but clears ``with_bytes``, so it sends the
reservation alone through the same path as a charge, and no count. The
unit raises ``fe_fcs_o[p]`` in the frame end's cycle whenever the frame end
pairs with a header, whether that header is lost, overruns or comes in the
same cycle. ``wg_host_counters`` adds the pulses of all ports into
``FE_FCS`` with a saturating adder, because several ports can end a frame
in one cycle.

A record waits in place until its sends are taken. A header that takes a
release entry whose record still has a send pending moves that send to a
one-entry spill register of its port first. Because the overrun pulse of a
port does not name its entry, the unit follows each port's release head
from ``release_i``. A charged decision that matches no waiting record (its
entry overran, or the decision came in its due cycle) gives its reservation
back through a close held in a late-close register of its port. A port
offers its spill register first, then its late close, then its records.
Both arbiters register their output, so a send leaves at least one cycle
after the event that completes its record.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``open_i``, ``hdr_timeout_i[31:0]``
     - in
     - ports open; open-header timeout in cycles
   * - ``hdr_done_i[NumEth]``, ``lost_i[NumEth]``, ``alloc_handle_i[NumEth]``
     - in
     - header completion, lost header, and the release handle of the
       completion cycle
   * - ``fe_valid_i[NumEth]``, ``fe_bytes_i[NumEth]``, ``fe_fcs_ok_i[NumEth]``
     - in
     - frame-end sideband
   * - ``dec_valid_i``, ``dec_i`` (``decision_t``)
     - in
     - outcome of a traffic lookup in t0 + 52
   * - ``release_i[NumEth]``, ``overrun_i[NumEth]``
     - in
     - a descriptor leaves (``desc_valid_o``), and it is an overrun
   * - ``chg_valid_o``, ``chg_ready_i``, ``chg_o`` (``pol_charge_t``)
     - out
     - to the policer
   * - ``cnt_valid_o``, ``cnt_ready_i``, ``cnt_o`` (``cnt_update_t``)
     - out
     - to the rule counters
   * - ``fe_orphan_o[NumEth]``, ``fe_missing_o[NumEth]``, ``fe_fcs_o[NumEth]``
     - out
     - event counter pulses

One spill register per port is enough, because a send never waits long
enough to meet a second reuse on its port. We count a send's wait from
the cycle in which its record has both its outcome and its end, and a late
close's from its decision. Three facts of the rest of the design limit how
close together the sends of one port can complete:

* a record sends only if it has a decision, and a decision comes at least
  ``ParserLat`` + 1 + ``LookupLat`` = 59 cycles after its header, because
  the key reaches the calendar 6 cycles after completion and the lookup
  starts at a later slot boundary
* two decisions of one port are at least ``R`` cycles apart, one calendar
  round for a 1G port and five slots (80 cycles) for a 2.5G port
* an entry is taken again at least ``D`` + 1 cycles after its last
  allocation, ``D`` being the port's fixed delay, because it is freed only
  after its descriptor leaves

Suppose a header takes the entry of record B while the spill register
still holds a send of an older record A. A was ended no later than the
next header of the port. If A completed at its end, B was allocated no
earlier, so B's entry is taken again at least ``D`` cycles after A
completed. If A completed at its decision, B's decision came at least
``R`` cycles later. Either way A's send has waited at least ``min(D, R)``
cycles.

.. list-table:: Shortest wait that can lose a send (cycles)
   :header-rows: 1

   * - build
     - 1G ports
     - 2.5G ports
   * - large
     - 256
     - 80
   * - small
     - 128
     -
   * - formal
     - 64
     -

A requesting port is granted within ``NumEth`` cycles in which its arbiter
is enabled, and the arbiter is enabled whenever its output register is
empty or taken. The policer refuses a waiting charge for at most
``ChargeStall`` = 12 cycles in a row, and while its FIFO holds charges it
takes at least ``ChargeTakes`` = 11 of them in any ``ChargeSpan`` = 58
cycles. Both follow from its issue rule: an issue blocks the next cycle
and the ninth, a check comes at most once a slot and cannot issue in the
cycle after it arrives, a sweep step comes every 64 cycles, and a host
state access issues at most every 11 cycles because it waits for its own
result. ``make policer-stall`` enumerates that rule and checks both
figures. The rule counters refuse an offered update for at most
``CountStall`` = 4 cycles in a row, the write cycles of three items issued
before it and one buffered CAN update.

.. list-table:: Longest wait for a grant (cycles)
   :header-rows: 1

   * - build
     - charges
     - counts
   * - large
     - 60 (10 takes in 58 cycles, then the register)
     - 10 x 5 = 50
   * - small
     - 4 x 13 = 52
     - 4 x 5 = 20
   * - formal
     - 2 x 13 = 26
     - 2 x 5 = 10

A port keeps its request up while it has anything to send, so it is
granted at least once in every such wait ``G``. A late close is a send of
its port that completes at its decision, and its frame's record sends
nothing, because the overrun or the discarded decision left that record
without a charge. Two sends of one port therefore complete at least 59
cycles apart, and a third at least 59 + ``R`` cycles after the first,
which is later than ``2G`` in every build. A port never has more than two
sends to serve at once, and a send waits at most ``2G`` (120 cycles in the
large build), which is below ``D``. If a send completed at its decision,
no younger send can complete within ``R``, so only an older one, completed
at least 59 cycles earlier, can be served first, and the wait is at most
``max(G, 2G - 59)`` (61 cycles in the large build, 52 in the small one),
below ``R``. The spill register is served ahead of the entries, and the
counts need far less, so ``SpillFree_A`` holds. In the large build 10
sources of 13 cycles each would be too slow, so there ``G`` comes from the
policer's take rate.

``wg_policer`` asserts its two figures (``ChargeRefusedBound_A``,
``ChargeTakeRate_A``) and ``wg_rule_counters`` its own
(``CountRefusedBound_A``), in simulation. ``rule_counters_stall`` proves
the counters' bound on their RTL, ``policer_charge_stall`` the policer's
refusal bound and ``policer_charge_rate`` its take rate. The proof
``frame_end_spill_wait`` (``make formal``) shows the formal build's grant
waits under those refusal bounds, and ``frame_end_spill_free`` shows
``SpillFree_A`` and ``LateCloseFree_A`` of the formal build from those
waits and the decision pace (``frame_end_spill_small`` repeats both for
the small build). The ``frame_end`` unit test drives the worst case of the
spill argument.

One late-close register per port is enough for the same reason. Its next
late close can come only with the port's next decision, at least ``R``
later, and the close in it is granted within ``max(G, 2G - 59)`` cycles of
its decision. ``LateCloseFree_A`` watches for an overwrite. A single
register shared by the ports, served as one more arbiter source, could
wait 60 cycles for its grant while late decisions of other ports came
every slot, and it would lose a close with its reservation. The
``frame_end`` test also drives late decisions at every port's lookup rate
while the frame ends of the other ports hold the arbiter and the policer
refuses as long as it may, and checks every close against its model.

A charge or close reaches the policer's issue at most ``2G`` + 71 cycles
after its send completes: ``2G`` to the grant, 13 in the output register
(``ChargeStall`` refused cycles and the taking one) and 58 in the policer's
FIFO, which holds at most 7 charges ahead of it and issues at least
``ChargeTakes`` = 11 of them in any ``ChargeSpan`` cycles. That is 191
cycles in the large build, 175 in the small one and 123 in the formal one,
so the specification bounds the delay at 256 cycles. The 64 cycles that it
gave before could be broken when every port sends at once and the policer
refuses as long as its issue rule allows. Meeting 64 would need the
policer to take charges several times faster at its worst than its issue
rule allows, so we widened the bound instead. A charge applied later
moves the tokens by at most rate x delay, 80 bytes at 1 Gb/s over 640 ns,
which is inside the allowance of the accuracy requirement at that rate
(125 bytes over 1 ms, or one maximum frame if that is larger). A rule
count takes the same path through the counters, whose wait is shorter.

The four arbiters of ``wg_frame_end`` and the source choice of ``wg_log_rec``
are instances of ``wg_rr_arbiter``. It grants the lowest request above the
last one granted, and when there is none the lowest request, so the search
wraps to source 0. A mask register holds the sources above the last grant.
Reset sets it to all ones, so the first grant goes to the lowest request,
and it is loaded on the clock edge after every grant. The grant is
combinational from the requests, ``enable_i`` and the mask. While
``enable_i`` is low the grant is zero and the mask holds. The user
registers the granted payload itself. A source that keeps its request is
granted within ``Width`` cycles in which ``enable_i`` is high.

.. list-table:: ``wg_rr_arbiter``
   :header-rows: 1

   * - parameter or port
     - dir
     - meaning
   * - ``Width``
     - parameter
     - number of sources, 1 or more
   * - ``req_i[Width]``
     - in
     - requests, source 0 at bit 0
   * - ``enable_i``
     - in
     - a grant is taken in this cycle
   * - ``grant_o[Width]``
     - out
     - one-hot grant in the same cycle, or zero

.. list-table:: Users of ``wg_rr_arbiter``
   :header-rows: 1

   * - user
     - ``Width``
     - ``req_i``
     - ``enable_i``
   * - charges of ``wg_frame_end``
     - ``NumEth``
     - ports
     - ``!chg_valid_o || chg_ready_i``
   * - counts of ``wg_frame_end``
     - ``NumEth``
     - ports
     - ``!cnt_valid_o || cnt_ready_i``
   * - meter sends of ``wg_frame_end``
     - ``NumEth``
     - ports
     - ``!mchg_valid_o || mchg_ready_i``
   * - SDU counts of ``wg_frame_end``
     - ``NumEth``
     - ports
     - ``!sdu_valid_o || sdu_ready_i``
   * - sources of ``wg_log_rec``
     - 2 x ``NumPorts`` + ``NumTableIds``
     - pending overruns, lost headers and uncorrectable words
     - no decision pending

``wg_rule_counters`` holds the packet and byte counts in SECDED RAM behind
one read-modify-write pipeline with forwarding. CAN updates come from the
decision in t0 + 52 (at most one a slot) and are always taken. Ethernet
updates come from ``wg_frame_end`` through ``cnt_valid_i``, ``cnt_ready_o``
and ``cnt_i``. Host commands use the command port of table 8.

The word is ``{invalid, bytes, packets}``, 129 bits. An item is issued in
cycle s, its RAM read is in s, its new word is formed in s + 2 and written
in s + 3. The single port writes in that last stage, so no read is issued
in a cycle with a write. The new word is formed from the words of the two
items ahead when they hold the same counter, because its read missed their
writes. Issue order is the buffered CAN update, the Ethernet update, the
command's next item, then scrub, which reads one word every 16 cycles while
``SCRUB_EN`` is set and writes back only a corrected or uncorrectable word.
A ``TBL_FILL`` issues one write item a cycle. ``TBL_SYNC`` from the epoch
controller is answered at once, as the counters have no view.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``dec_valid_i``, ``dec_i`` (``decision_t``)
     - in
     - decision of t0 + 52; the top passes it only when the release line
       took the result (``wr_taken_o``), so a late CAN decision counts
       nothing
   * - ``cnt_valid_i``, ``cnt_ready_o``, ``cnt_i`` (``cnt_update_t``)
     - in/out
     - Ethernet update from ``wg_frame_end``
   * - command port, table 8
     - in/out
     - as every table, with ``scrub_en_i``, ``init_done_o``, ``ecc_corr_o``,
       ``ecc_uncorr_o`` and ``ue_evt_valid_o``, ``ue_evt_o`` (``ue_loc_t``)

Lookup control takes ``max_frame_i`` for the reservation of a frame without
a length hint and drives ``pol_chk_valid_o`` and ``pol_chk_o``. It skips the
check of an action whose policer index is beyond the build's pool. With the
context in t0 + 44 it also gives ``ctx_key_o``, the ACL key rebuilt from the
context's request and labels.

Resolve takes the check itself (``pol_chk_valid_i``, ``pol_chk_i``) to keep
the reservation that the policer added, ``ctx_key_i``, ``pol_res_valid_i``
and ``pol_res_i``. It drives ``pol_commit_o`` and, beside its release write,
``dec_valid_o`` and ``dec_o``. Lookups are a slot apart and resolve spans 8
cycles, so the decision is held in one register while a valid bit shifts to
the write offset. The policer outcome is merged into that register in
t0 + 50. ``decision_t.policer`` and ``reserve`` are 0 unless ``charged``.

Log
~~~

The log turns decisions, overruns, lost headers and uncorrectable words
found outside lookups into 32-byte records (``log_record_t``), queues them
in a FIFO of 16 and writes them to the host ring through the AXI4 master.
It has three units. ``wg_log_rec`` builds the records, ``wg_log_master``
holds the FIFO, the ring pointers and the AXI4 channels, and
``wg_host_log`` holds the ``LOG_*`` registers inside the host port. Nothing
in the log can stall a lookup, a release or a host access. A record that
finds no room is dropped and counted.

Several ports can report an overrun or a lost header in one cycle, so the
builder keeps one pending event per source: one for the decision, one
overrun and one lost header per port and one uncorrectable word per table,
each with the time of its event cycle. Every cycle it chooses one. The
decision comes first, and because decisions arrive at most once a slot it
never waits more than one cycle. The other sources are served round-robin
by ``wg_rr_arbiter``, which is disabled in a cycle that takes the decision.
The chosen payload is merged with an AND-OR tree into the output
register, which keeps the 61-source choice of the large build inside one
cycle. An event that meets its own source still pending is dropped.

.. list-table:: ``wg_log_rec``
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``enable_i``, ``time_i[63:0]``
     - in
     - ``LOG_CTRL.ENABLE`` and the timebase in ns
   * - ``dec_valid_i``, ``dec_i`` (``decision_t``)
     - in
     - decision of a traffic lookup in t0 + 52, from resolve
   * - ``overrun_i[NumPorts]``, ``overrun_desc_i[NumPorts]`` (``desc_t``)
     - in
     - overrun pulse and descriptor of the release line at due
   * - ``safe_action_i[2]`` (``action_t``)
     - in
     - safe action of each epoch, for the overrun record
   * - ``lost_i[NumPorts]``
     - in
     - header lost at a full release queue
   * - ``ue_evt_valid_i[NumTableIds]``, ``ue_evt_i[NumTableIds]`` (``ue_loc_t``)
     - in
     - uncorrectable word found by scrub, a walk or a command
   * - ``rec_valid_o``, ``rec_ready_i``, ``rec_o`` (``log_record_t``)
     - out/in
     - one record a cycle; dropped when ready is low
   * - ``drop_o[2 * NumPorts + NumTableIds + 1]``
     - out
     - registered drops: one bit per source that met a pending event, and
       the top bit for a full FIFO

The master takes a record from the FIFO when ``ENABLE`` is set, fewer than
four writes are outstanding and no write of a failed run is still owed. A
slot pointer runs ahead of the head by the number of outstanding writes, so
the ring-full test is one compare of the pointer's successor with the tail,
and the record's address (base plus 32 times the slot) is added when the
record is taken. Four entries hold the outstanding records. Separate
pointers feed the AW and W channels from them, and a third retires them as
responses come back in order. Two beats per record and one take per cycle
keep W busy in every cycle the slave is ready. After an error response the
slot pointer returns to the head, and responses still owed only drop their
records until the last one arrives.

.. list-table:: ``wg_log_master``
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``open_i``
     - in
     - ports open; ``bready`` follows it
   * - ``rec_valid_i``, ``rec_ready_o``, ``rec_i``
     - in/out
     - records from the builder into the FIFO
   * - ``enable_i``, ``base_i``, ``size_i``, ``tail_i``
     - in
     - ring registers
   * - ``ring_clear_i``
     - in
     - a ``LOG_SIZE`` write, which sets the head and the slot pointer to 0
   * - ``head_o``, ``outstanding_o``, ``level_o``
     - out
     - ``LOG_HEAD``, writes outstanding and FIFO level for ``LOG_STATUS``
   * - ``buserr_o``
     - out
     - pulse on the error response that stops the engine
   * - ``drop_o[2]``
     - out
     - registered drops: a full ring, and a response to a failed or
       abandoned write
   * - ``m_axi_*``
     - in/out
     - AXI4 write master

``wg_host_log`` decodes the log words of the register file after its SLVERR
checks. It clears ``ENABLE`` and sets ``BUSERR`` on ``buserr_i``, gives
``RUN`` to the write check of ``LOG_BASE`` and ``LOG_SIZE``, and raises
``IRQ_LOG_PEND`` (head not equal to tail), ``IRQ_LOG_OVF`` and
``IRQ_LOG_BUSERR``. The drop bits of both units are summed in one cycle and
added to the saturating ``LOG_OVF`` in the next, so a drop shows three
cycles after it happened.

Per-stream filtering and gating
-------------------------------

Ethernet lookups also run the stages of IEEE 802.1Qci: stream
identification, a stream filter, a stream gate and a flow meter, ahead of
the policer. The stages read their state at fixed offsets inside the
52-cycle lookup, so no fixed delay and no lookup latency changed. Every new
configuration is banked per view and every stream identity entry carries a
membership bit per view, like the older tables. The sticky flags, the
filter counters, the meter state and the gate records are runtime state and
are never checksummed.

.. list-table::
   :header-rows: 1

   * - unit
     - table
     - state
   * - ``wg_stream_stage``
     - none
     - one context per slot in flight, no RAM
   * - ``wg_hash_table`` (``KeyW`` 67, ``ResW`` 8)
     - 9, stream identity
     - versioned entries, ``stream_buckets`` per way
   * - ``wg_stream_filter``
     - 10, stream filters
     - banked configuration, shared counters, blocked flags
   * - ``wg_stream_gate``
     - 11, stream gates
     - banked configuration and lists, a record per gate and view, closed
       flags
   * - ``wg_flow_meter``
     - 12, flow meters
     - banked configuration, shared two-bucket state, mark-all-red flags

The frame end gained the end verdict, the meter charges and the SDU counts.
The host port, the epoch controller and the timebase gained the registers,
the walks of four more checksums, SYNC of four more tables, the flag clear
of a flip and the jump generation.

Stream stages
~~~~~~~~~~~~~

``wg_stream_stage`` runs the per-stream stages of every lookup inside the
lookup pipeline. It takes the dispatch beside lookup control, forms the
stream key from the method of the lookup's tag, and drives the stream
identity table (table 9, a sixth ``wg_hash_table`` with ``KeyW`` =
``StreamKeyW``, ``ResW`` = ``FilterW`` and ``stream_buckets``), the filter
configuration read, the gate record read and the meter check at fixed
offsets. In ``t0 + 35`` it decides the entry condition, reads the sticky
flags, sets a gate's flag and commits the meter check. In ``t0 + 41`` it
sends the filter counts and hands ``stream_res_t`` to resolve. The stage
holds no RAM of its own.

Like lookup control, we keep one context per slot in flight. Entry ``k``
holds the lookup dispatched ``k`` slots earlier and shifts at every
boundary. The last step is in ``t0 + 40``, so three entries are enough. Every
step falls on a phase other than 0, so no step meets the shift, and
generate checks in the unit refuse offsets in ``wg_pkg`` that would break
that.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``phase_i``, ``disp_valid_i``, ``disp_req_i``, ``disp_epoch_i``, ``disp_test_i``
     - in
     - calendar phase and dispatch, as lookup control takes them
   * - ``globals_i[2]`` (``globals_t``), ``max_frame_i[15:0]``
     - in
     - stream methods and default actions of both views, and ``MAX_FRAME``
   * - ``sid_lkp_valid_o``, ``sid_lkp_key_o[66:0]``, ``sid_lkp_epoch_o``
     - out
     - stream identity lookup in ``t0 + 1``, from a register
   * - ``sid_res_valid_i``, ``sid_res_i`` (``hash_res_t``)
     - in
     - its result in ``t0 + 6``, filter index in ``result[7:0]``
   * - ``fcfg_rd_valid_o``, ``fcfg_rd_view_o``, ``fcfg_rd_filter_o[7:0]``
     - out
     - filter configuration read in ``t0 + 6``
   * - ``fcfg_i`` (``filter_cfg_t``), ``fcfg_ue_i``
     - in
     - its data in ``t0 + 8``
   * - ``gate_rd_valid_o``, ``gate_rd_view_o``, ``gate_rd_gate_o[4:0]``, ``gate_rd_time_lo_o[31:0]``, ``gate_rd_gen_o[7:0]``
     - out
     - gate record read in ``t0 + 9``, with the request's ``time_lo`` and ``jump_gen``
   * - ``gate_res_i`` (``gate_res_t``), ``gate_closed_on_invalid_i``
     - in
     - gate verdict and the gate's ``closed_on_invalid`` in that view, in ``t0 + 12``
   * - ``mtr_chk_valid_o``, ``mtr_chk_o`` (``meter_check_t``)
     - out
     - meter check in ``t0 + 26``
   * - ``acl_valid_i``, ``acl_res_i`` (``acl_res_t``), ``early_ue_i``
     - in
     - ACL result registered in ``t0 + 35``, and lookup control's gathered ``ue`` of the label, FDB and CAN route reads
   * - ``blk_filter_o[7:0]``, ``blocked_i``, ``closed_gate_o[4:0]``, ``closed_i``
     - out, in
     - sticky flag reads, combinational in the filter and the gate, used in ``t0 + 35``
   * - ``gate_set_valid_o``, ``gate_set_gate_o[4:0]``
     - out
     - sets a gate's closed flag in ``t0 + 35``
   * - ``mtr_commit_o``
     - out
     - commit of the meter check in ``t0 + 35``; 0 cancels it
   * - ``mtr_res_valid_i``, ``mtr_res_i`` (``meter_result_t``), ``mtr_drop_yellow_i``
     - in
     - meter outcome in ``t0 + 40``, and the ``drop_yellow`` bit of the meter's configuration in the tag's view
   * - ``cnt_valid_o``, ``cnt_o`` (``filter_count_t``)
     - out
     - counter update in ``t0 + 41``, traffic lookups that ran the stages only
   * - ``res_valid_o``, ``res_o`` (``stream_res_t``)
     - out
     - outcome of every lookup in ``t0 + 41``

The steps of one lookup are:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t0
     - method of the port from ``globals_i`` of the tag; none for a CAN
       kind and for a port at or above ``NumEth``; key ``{port, method,
       vid, mac}`` registered, with the destination MAC for the null
       stream method and the source MAC for the source stream method
   * - t0+1
     - identity lookup presented when the method is 1 or 2
   * - t0+6
     - filter read on a hit whose filter is below the build's count; the
       result's ``ue`` is kept
   * - t0+8
     - the lookup has a stream when the configuration word is good and
       ``pcp_any`` is set or ``pcp`` equals the request's PCP
   * - t0+9
     - gate record read when the stream's filter has ``gate_en`` and its
       gate is below the build's count
   * - t0+12
     - gate verdict and ``closed_on_invalid`` kept
   * - t0+26
     - meter check when the filter has ``meter_en`` and its meter is below
       the build's count; the reservation is ``length_hint``, or
       ``max_frame_i`` of this cycle when the hint is 0, and ``yellow_in``
       is the request's DEI
   * - t0+35
     - entry condition, flags, gate flag set and meter commit (below)
   * - t0+40
     - meter stage from the registered meter outcome; outcome and counts
       registered
   * - t0+41
     - ``cnt_o`` and ``res_o`` leave flops

The stages run when the lookup has a stream and its entry condition holds:
lookup control reports no uncorrectable label, FDB or CAN route word, the
scan did not give its safe case, and the action (the winner's, or the
default action of the tag's globals) permits. An uncorrectable identity
entry or filter configuration word leaves the lookup without a stream, so
the stages do not run. In ``t0 + 35`` a lookup that runs the stages is:

* blocked when ``blocked_i`` is set;
* otherwise gate closed when it has a gate and ``closed_i`` is set or the
  verdict is not open;
* otherwise passing.

The gate's flag is set by a traffic lookup whose gate was closed by the
schedule (``schedule`` set, ``closed_i`` clear) and whose gate has
``closed_on_invalid`` in the tag's view. The meter check is committed for a
passing traffic lookup with a meter. Test lookups run every step, but they
set no flag and never commit, and their counts are not sent.

In ``t0 + 40`` a passing lookup whose meter configuration was good takes the
color: red is a meter drop and counts as red, yellow is a meter drop when
``drop_yellow`` is set and otherwise sets ``drop_eligible``. An internal
priority value is given only by a passing lookup whose gate verdict has
``ipv_en``. ``stream_res_t.ue`` is set by an uncorrectable identity entry,
filter configuration word or meter configuration word. The stage sets
``ue`` for the meter whenever a check was presented, also when the ACL
denied the frame, because the lookup read that word, as for the labels.
``matched``, the filter, its ``log``, ``max_sdu_en``, ``max_sdu`` and
``block_oversize`` are given only when the stages ran. The meter fields
(``meter_reserved``, ``meter``, ``excess``, ``meter_reserve``) are given
only when the meter reports ``reserved`` for a committed check, and
``excess`` is set for a yellow reservation.

The flag reads are combinational from flops in the filter and the gate, and
the flag index is a context register, so the ``t0 + 35`` decision stays
inside a cycle. The outputs of ``t0 + 41`` come from registers, and the
unit estimates at 609 ps to spare at 2.5 ns in the large build after
synthesis (1,412 cells, 424 of them registers).

``drop_yellow`` is not part of ``meter_result_t``, so the meter gives it
beside the result (``res_drop_yellow_o`` of ``wg_flow_meter``), and a test
lookup tells a yellow drop from a drop-eligible frame as traffic does.

Assertions of the unit check that every result arrives at its offset
(``SidResultOnTime_A``, ``AclOnTime_A``, ``MeterOnTime_A``) and no other
(``NoStraySidResult_A``, ``NoStrayMeterResult_A``), that the meter reserves
only for a committed check, that tests set no flag and commit nothing, and
that a count is passing or not passing, with red only on passing.

Lookup control
~~~~~~~~~~~~~~

Lookup control gives ``early_ue_o``, the gathered ``ue`` of the label, FDB
and CAN route reads of the context that holds the lookup in ``t0 + 35``.
The stream stage takes the ACL result from the scan directly. The policer
check of ``t0 + 36`` is unchanged, and resolve cancels it for a stream
drop.

Resolve
~~~~~~~

Resolve takes ``stream_valid_i`` and ``stream_i`` (``stream_res_t``) in
``t0 + 41`` into one register, which the merge of ``t0 + 44`` reads.
Lookups are a slot apart, so the register is not overwritten before its
context arrives. Assertions check that every context follows an outcome by
exactly three cycles.

* ``stream_i.ue`` makes the decision safe, as any uncorrectable word does.
* A decision that is not safe takes the stream flags into
  ``desc.stream``. A stream drop clears ``permit`` and ``egress``, and an
  internal priority value replaces ``queue``, also on a drop.
* A safe decision carries no stream flag, and the safe action and route
  decide ``queue``. This also holds when the policer's configuration word
  turns the decision safe in ``t0 + 50``.
* The policer commit of ``t0 + 45`` is 0 for a safe decision and for a
  stream drop, and the outcome of such a check is ignored.
* ``decision_t.stream`` is the stream outcome with its flags replaced by
  those the descriptor kept, so a decision that turned safe after its
  stages ran still gives ``matched``, the filter, the maximum SDU fields
  and the meter reservation to the frame end.

Log
~~~

``wg_log_rec`` writes a stream record (cause 7) for a traffic decision
whose descriptor has a stream drop and whose filter has ``log``
(``decision_t.stream.log``). The cause order is safe, stream, policer
exceed, deny. The record holds the key, port, rule and flag bytes of a deny
record, and the action word carries the filter index in [7:0] and the
descriptor's ``meter_drop``, ``gate_closed`` and ``filter_blocked`` bits in
[8], [9] and [10]. The four new tables add four uncorrectable-word sources to the
round-robin choice. The proof ``log_rec_once`` failed on the bound of
``2 * NumPorts + 16`` cycles with 13 table ids, and it passes with
``2 * NumPorts + NumTableIds + 7``, four cycles more. The figure of
``2 * NumPorts + 15`` cycles in the Log section of the interface
specification grows by the same four cycles.

Lookup timeline, stream rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t0
     - stream method and key formed from the dispatch
   * - t0+1
     - stream identity key presented (``OfsStreamKey``)
   * - t0+6
     - stream identity result registered; filter configuration read
       (``OfsFilterRead``)
   * - t0+8
     - filter configuration registered (``EccLat`` = 2)
   * - t0+9
     - gate record read (``OfsGateRead``)
   * - t0+12
     - gate verdict registered (``GateLat`` = 3)
   * - t0+26
     - meter check presented (``OfsMeterCheck``)
   * - t0+35
     - entry condition, flag reads, gate flag set and meter commit
       (``OfsStreamCommit``); the flip clear of ``b + 34`` comes one cycle
       before the first read of a new-epoch lookup (``FlipClearDelay``)
   * - t0+40
     - meter outcome registered (``OfsMeterResult``)
   * - t0+41
     - filter counts and stream outcome (``OfsStreamCount``)
   * - t0+45
     - policer commit, 0 for a stream drop

RAM read offsets, stream rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - offsets from the unit's start
     - offsets from t0
     - phases
   * - stream identity, 8 entry RAMs
     - t+2 (lookup presented in t)
     - t0+3
     - 3
   * - filter configuration
     - t (read presented in t)
     - t0+6
     - 6
   * - meter configuration and state
     - t+2 or t+3 (check presented in t)
     - t0+28 or t0+29
     - 12 or 13

The gate records that a lookup reads in ``t0 + 9`` are flops, so the gate's
configuration and list RAMs see no lookup read. The filter counter RAM is
updated through its own read-modify-write pipeline from ``t0 + 41`` and is
not read by a lookup. Each of these RAMs is read by one lookup offset, so
lookups 16 cycles apart never meet on one of them.

Stream filters
~~~~~~~~~~~~~~

``wg_stream_filter`` holds table 10. The filter configuration of both views
sits in one banked SECDED RAM at address ``{view, filter}``. The six
counters of each filter share a second SECDED RAM behind one
read-modify-write pipeline with forwarding, copied from
``wg_rule_counters``. The blocked flags are flops. The unit has three
parts: ``wg_filter_maint`` (boot image, commands of target 0, SYNC, the
walk and scrub of the configuration), ``wg_filter_counters`` (the counter
pipeline and the commands of targets 1 and 2) and ``wg_filter_flags``
(blocked flags and the clear bits of both banks). Sizes follow
``build_cfg(Build).num_filters`` (256, 64 and 4).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``epoch_i``
     - in
     - active epoch, for the shadow bank of commands and the walk
   * - ``rd_valid_i``, ``rd_view_i``, ``rd_filter_i[7:0]``
     - in
     - configuration read of a lookup in t0 + 6, at most one per slot,
       filter below the build's count
   * - ``rd_cfg_o`` (``filter_cfg_t``), ``rd_ue_o``
     - out
     - the word and its uncorrectable flag, registered in t0 + 8
   * - ``blk_filter_i[7:0]``, ``blocked_o``
     - in/out
     - blocked flag of one filter, combinational from the flops (read by
       the stage in t0 + 35); 0 for a filter beyond the count
   * - ``set_valid_i[NumEth]``, ``set_filter_i[NumEth]``
     - in
     - block requests of the end verdicts, any number of ports in a cycle
   * - ``flip_clear_i``, ``flip_view_i``
     - in
     - flip clear in b + 34 with the newly active view
   * - ``blocked_vec_o[NumFilters]``, ``block_rise_o``
     - out
     - every flag, for ``FILTER_BLOCKED``; a pulse for ``IRQ_STREAM``
   * - ``cnt_valid_i``, ``cnt_i`` (``filter_count_t``)
     - in
     - counts of a traffic lookup in t0 + 41, always taken
   * - ``sdu_valid_i``, ``sdu_ready_o``, ``sdu_i`` (``filter_count_t``)
     - in/out
     - SDU count of a frame end, taken when both are high
   * - command port, table 10
     - in/out
     - as every table, with ``scrub_en_i``, the walk ports (checksum 10),
       ``init_done_o``, ``ecc_corr_o``, ``ecc_uncorr_o`` and
       ``ue_evt_valid_o``, ``ue_evt_o`` (``ue_loc_t``)

Commands of targets 1 and 2 go to the counters. SYNC, target 0 and every
other target go to the configuration sequencer, which answers an unknown
target with ``ST_BAD_INDEX``. ``cmd_ready_o`` is high when both parts are
free. The unit does not check the lock, which stays in the host register
file.

Configuration
^^^^^^^^^^^^^

The lookup read takes the RAM port in its cycle, and the sequencer may use
any cycle without one. Because lookups come at one phase of the slot,
maintenance has 15 cycles of every 16. ``rd_cfg_o`` is the RAM's output
register, so it holds the lookup's word only in t0 + 8. ``rd_ue_o`` is
high only in that cycle.

``wg_filter_maint`` follows ``wg_policer_maint`` and works on one word at a
time. After reset it writes 0 into both banks and raises ``init_done_o``.
Then, in order of priority, it serves the pending command, a walk step and
scrub:

* ``TBL_READ`` reads the bank named by ``view``. An uncorrectable word
  answers ``ST_UE`` with data 0.
* ``TBL_WRITE``, ``TBL_REPAIR`` and ``TBL_FILL`` write the image into the
  shadow bank of the cycle in which the sequencer starts them. A repair is
  a write and ignores ``view``. Once the epoch has changed since the start,
  no further word is written and the command answers ``ST_PROTECT``, so a
  stopped fill has written a prefix of its range. The host lock keeps that
  from happening.
* ``TBL_SYNC`` reads each word of the active bank and writes it into the
  shadow bank, skipping uncorrectable words.
* The walk reads the shadow bank in index order and feeds 5 bytes a word
  (the image, little-endian) to ``wg_crc_walk``. A restart drops the word
  in flight.
* Scrub visits both banks in turn, writes back a corrected word and leaves
  an uncorrectable one.

A configuration word counts in ``ECC_CORR`` and ``ECC_UNCORR`` only when
scrub reads it, once per word and pass. Lookups and commands count nothing.
Every uncorrectable word read by scrub, the walk, ``TBL_READ`` or SYNC is
reported with target 0 and the filter as index. The report does not name
the bank.

Counters
^^^^^^^^

The counter word is ``{invalid, red, not passing SDU, passing SDU, not
passing, passing, matching}``, 385 bits. An item is issued and reads the
RAM in s0, and its word is written in s3. The single port writes in s3, so
no read is issued in a cycle with a write.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - s0
     - issue; RAM read (a clear reads nothing)
   * - s1
     - address compares for forwarding
   * - s2
     - word corrected, or taken from s3 or s4 of an item of the same filter;
       six 64-bit increments, or the clear, or the read reply
   * - s3
     - word written; response out
   * - s4
     - word held for forwarding

Issue order is the buffered stage update, the frame end's SDU update, the
command's next item, then scrub, which reads one word every 16 cycles while
``SCRUB_EN`` is set. The stage sends at most one update a slot and never
waits, so one register holds it until the port is free. An update without
a count bit or with a filter beyond the count is dropped at the input. A
command item issues only when no update is offered, so a long run of SDU
updates holds host commands back. A clear reads nothing and may issue while
s3 writes, so ``TBL_FILL`` issues one clear a cycle.

* ``TBL_READ`` of target 1 returns matching, passing and not passing, and of
  target 2 passing SDU, not passing SDU and red, each with ``invalid`` in
  [192]. All of it comes from one word, so it is one update state.
* ``TBL_WRITE``, ``TBL_REPAIR`` and ``TBL_FILL`` clear all six counters and
  ``invalid`` of each filter named, whatever the image.
* An uncorrectable word read by any item is zeroed, flagged ``invalid`` and
  then updated, and is written back that way. ``TBL_READ`` of such a word
  answers ``ST_UE`` with the zeroed word.
* Every read of a counter word by an update, a command or scrub counts in
  the ECC counters, except a read whose word is replaced by forwarding. A
  corrected word is written back.
* Uncorrectable words found by ``TBL_READ`` are reported with the
  command's target, and those found by scrub with target 1.

The frame end's arbitration depends on how long the counters refuse an
offered SDU update. They refuse it for at most ``CountStall`` = 4 cycles in
a row: the write cycles of up to three items issued before it, and one
buffered stage update. Only that stage update can issue while the update
waits, and the next one is a slot away, so no further write comes between. ``SduRefusedBound_A`` asserts the bound in
simulation. In the ``stream_filter`` unit test (``make test``, seeds 1 to 3)
the longest refusal was 4 cycles, and runs of 4 occurred 385 to 399 times
per seed under dense SDU offers with stage updates in most slots.

Blocked flags
^^^^^^^^^^^^^

``wg_filter_flags`` keeps one blocked flag per filter and a copy of the
``clear_at_act`` bit of every word of both banks. The copy is loaded by
every write of the configuration RAM, the boot image, writes, fills,
repairs, SYNC and scrub write-back included. Because it is written exactly
when the RAM is, it keeps the bit of the last good write of an
uncorrectable word, which SYNC skips as well.

In each cycle the flip clear removes the flags whose bit is set in the bank
of ``flip_view_i``, and the sets of all ports are then ORed in. A flag set
in the clear cycle therefore ends set. ``blocked_o`` and ``blocked_vec_o``
show the flops, so a lookup that reads in t0 + 35 sees the sets and clears
of earlier cycles only. ``block_rise_o`` is registered. It is high in the
first cycle in which a new flag shows in ``blocked_vec_o``, and a flag that
is cleared and set in one cycle counts as a rise. No command writes a flag.

Error reports
^^^^^^^^^^^^^

The two RAMs can report in the same cycle. Counted events wait in a 2-bit
pending count per kind and leave one a cycle on ``ecc_corr_o`` and
``ecc_uncorr_o``. A second uncorrectable-word report in one cycle waits in
a spare register. Scrub of the configuration takes at least five cycles a
word, and every counter report needs a write-back cycle, so neither the
count nor the spare register can overflow. ``CorrFits_A``, ``UncorrFits_A``
and ``SpareFree_A`` check this.

.. list-table:: Macro mapping, large build
   :header-rows: 1

   * - RAM
     - data + check bits x words
     - macro
     - tiles
   * - stream filter configuration
     - 38 + 7 x 512
     - 256x64
     - 1 x 2
   * - stream filter counters
     - 385 + 10 x 256
     - 256x256
     - 2 x 1

Verification
^^^^^^^^^^^^

The ``stream_filter`` unit test runs the small build against a model of
both banks, the counters and the flags, written from the specification.
Lookup reads at phase 6 of every slot check random words of either view.
Random commands of all three targets, SYNC and flips run beside stage
updates in most slots, SDU updates in dense bursts and flag sets from
several ports. A counter read must match a state that the model held
between its accept and its response, and a clear raced by updates of its
filter must leave the updates after one point of that window. The walk
checksum is computed by the bench bit by bit over the specification's byte
order, and that routine is checked against the CRC-32 check value of
``123456789``. Directed cases cover the boot image, refused commands, a
fill stopped by a flip, words with one or two flipped bits in both RAMs
(read by lookups, commands, an update, the walk, SYNC and scrub), counters
that wrap at 2^64, flip clears with and without ``clear_at_act`` and a set
in the clear cycle, and scrub rounds in which both RAMs report in the same
cycle.

Stream gates
~~~~~~~~~~~~

``wg_stream_gate`` (table 11) holds the banked gate configuration and lists in two SECDED
RAMs and keeps one schedule record per gate and view in flops. A lookup reads its gate's
record in t0 + ``OfsGateRead`` (9) and gets the verdict three cycles later (``GateLat``),
without touching a RAM. A sequencer moves every record forward as time passes, and a restart
engine rebuilds a record from its configuration and list after each event that may have made
it wrong. The sticky closed flags sit beside the records.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``epoch_i``, ``time_i[63:0]``
     - in
     - active epoch (write protection only) and timebase (integer ns)
   * - ``jump_i``, ``jump_gen_i[7:0]``
     - in
     - pulse in the first cycle of a stepped or adjusted time, and ``JUMP_GEN`` of this cycle
   * - ``rd_valid_i``, ``rd_view_i``, ``rd_gate_i[4:0]``, ``rd_time_lo_i[31:0]``, ``rd_gen_i[7:0]``
     - in
     - record read in t0 + 9: epoch tag, gate below the build's count, ``time_lo`` and
       ``jump_gen`` of the request
   * - ``rd_res_o`` (``gate_res_t``), ``rd_closed_on_invalid_o``
     - out
     - verdict of the read, registered in t0 + 12, and the ``closed_on_invalid`` bit of the
       gate's configuration in the read view
   * - ``closed_gate_i[4:0]``, ``closed_o``
     - in/out
     - the gate's sticky flag, combinational from flops
   * - ``set_valid_i``, ``set_gate_i[4:0]``
     - in
     - sets a sticky flag, seen from the next cycle
   * - ``flip_clear_i``, ``flip_view_i``
     - in
     - clears the flag of every gate whose configuration in ``flip_view_i`` has
       ``clear_at_act``; a set of the same cycle lands after the clear
   * - ``closed_vec_o[NumGates]``, ``close_rise_o``, ``restart_busy_o``
     - out
     - every flag (``GATE_CLOSED``); a pulse in the first cycle a flag reads 1 after 0; any
       record restarting (``STREAM_STATUS.GATE_RESTART``)
   * - command port, table 11
     - in/out
     - as every table, with ``scrub_en_i``, the walk ports (checksum 11), ``init_done_o``,
       ``ecc_corr_o``, ``ecc_uncorr_o`` and ``ue_evt_valid_o``, ``ue_evt_o`` (``ue_loc_t``,
       target 0 configuration with the gate as index, target 1 list with ``g * L + i``)

The unit is split into ``wg_gate_maint`` (boot image, commands, SYNC, walk and scrub),
``wg_gate_records`` (the records and their flags), ``wg_gate_sequencer``,
``wg_gate_restart`` with its divider ``wg_gate_divider``, and ``wg_gate_lookup`` (the read
pipeline). Types and the sequencer period are in ``wg_gate_pkg``.

Records
^^^^^^^

A record (``gate_record_t``, 281 bits) holds the previous, current and next interval of its
gate's schedule in its view. It stores the three start times and the end of the next interval
as full 64-bit times, the state of each interval (open, ``ipv_en``, ``ipv``), the list entry of
the next interval and the list length. The interval before the base time is the initial state
from time 0 with no priority value. A record restarted before the base time therefore holds an
empty previous interval, the initial state as current and entry 0 as next. A list of length 0
gives an endless record in the initial state.

Beside each record the unit keeps its jump generation and three flags:

* ``busy``: the record is restarting and every lookup of it gets the restart state;
* ``pend``: the record was touched and waits for the restart engine;
* ``held``: the restart engine is working on it (at most one record).

A touch sets ``busy`` and ``pend``. Reset sets both for every record, so the end of
initialization starts every record. The touches are:

* every configuration or list word that a command or SYNC writes, for the record of that
  gate in the written bank (registered, one cycle after the write);
* the start and the end of SYNC, for every record of the shadow view;
* ``jump_i``, for every record of both views, which also take ``jump_gen_i``.

A touch wins over a fill or an advance of the same record in the same cycle. A fill of a
record whose ``pend`` is set again since it was taken is dropped, and the record waits for the
engine once more.

The large build holds 64 records, about 18,700 flops with their generations and flags.

Lookup read
^^^^^^^^^^^

The read rebuilds the completion time as ``T = now - back`` with
``back = now[31:0] - time_lo`` modulo 2^32. ``T`` is at or after an edge ``e`` exactly when
``now - e`` does not borrow and is at least ``back``. The three stages are:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - s0 (t0 + 9)
     - record, generation, ``busy`` and the configuration bits selected; ``back`` from a 32-bit
       subtract; stale when ``busy`` is set or ``rd_gen_i`` differs from the record's
       generation or from ``jump_gen_i``
   * - s1
     - ``now - e`` for the four edges, four 64-bit subtracts side by side
   * - s2
     - 32-bit compares with ``back``, choice of next, current or previous interval, verdict
       registered into ``rd_res_o`` (t0 + 12)

The comparison with ``jump_gen_i`` covers the cycle of a jump, in which the records still hold
the old generation. A stale read, or a ``T`` outside the three intervals, gives
``restart_open`` with no priority value and ``schedule`` 0. An interval without ``ipv_en``
gives ``ipv`` 0. ``restart_open`` and
``closed_on_invalid`` come from flop copies of both banks, which every configuration write,
fill, repair, SYNC and the boot image update, together with ``clear_at_act``.

Sequencer
^^^^^^^^^

The sequencer visits one record a cycle and every record once in its period ``V``:
``V = 2 * NumGates`` = 64 cycles in the large build and 16 in the small one. The formal build
has four records and pads its period to 8 cycles, because a visit needs its previous advance
to have landed.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - a0
     - record selected; a valid, not endless record goes on
   * - a1
     - due when ``time_i`` has reached the start of the next interval; the list RAM is read at
       the entry after it (wrapping at the length)
   * - a3
     - entry read; new end of the next interval = old end + interval, saturating at 2^64 - 1
       for a base time close to it
   * - a4
     - record advanced (previous = current, current = next, next = the entry read), or
       returned to ``busy`` when the entry is uncorrectable or shorter than ``GateMinNs``

A touch of the record while its advance is in flight drops the advance. The sequencer always
gets the list RAM. A record reads it once per interval, so the sequencer takes about one RAM
cycle per record in every ``GateMinNs``, and fewer with longer intervals.

A record advances at most ``V + 4`` cycles after time has passed the end of its current
interval, which is 204 ns in the large build at 3 ns per cycle. After a restart the first
advance comes at most 86 + ``V`` + 4 cycles after the time sample (462 ns). The next interval
is at least ``GateMinNs`` long, so time never passes the end of a record. A record also always
holds the interval that contains the time now and the interval before it. A ``T`` at most
``GateMinNs`` before the read time is therefore always inside the record, and its verdict is exact. Under
the rated traffic a request waits at most one calendar round for its slot, so its read comes
at most 271 cycles (813 ns at 3 ns per cycle) after the header completed. A key queue that
holds two requests of one port can double that wait. A ``T`` more than ``GateMinNs`` back
gets the restart state when it lies before the previous interval.

Restart
^^^^^^^

The restart engine takes one pending record at a time, round robin over the records through a
``wg_rr_arbiter``, and rebuilds it:

#. read the configuration word (base, ``initial_open``, length);
#. read the list entries below the length, one per free RAM cycle, into a 16-entry buffer, and
   sum their intervals into the cycle time ``C`` (36 bits);
#. sample ``now`` and form ``now - base``; before the base time, fill the record from the
   initial state and entry 0;
#. divide: ``x = (now - base) mod C`` and whether the quotient is zero;
#. walk the buffer, subtracting intervals from ``x`` until the remainder is below the
   interval of entry ``i``, which is the entry with ``S(i) <= x < S(i) + interval(i)``;
#. current start = ``now - remainder``, previous start = current start minus the interval of
   entry ``i - 1`` (the initial state from 0 when ``i`` is 0 in the first cycle), next start and
   end from the intervals of ``i`` and ``i + 1``;
#. write the record and clear ``busy``.

An uncorrectable configuration or list word, or an entry below the length with an interval
under ``GateMinNs``, ends the restart with the record left ``busy`` and not pending. It stays
in the restart state until another touch, as the interface specification asks for a short
entry. We treat an uncorrectable word the same way, since the record cannot be built without
it. A repair of the word touches the record.

A touch of the record aborts the restart, and the record stays pending. While a write, fill,
repair or SYNC runs, the engine takes no record of the bank being written. A restart that
started before the command is aborted by the touch of any word of its gate that the command
writes, so no record is ever built from a mix of old and new words. The records of the
written bank restart after the command ends.

A restart of a record with ``l`` list entries takes ``77 + 2 * l`` cycles without waits for the
RAMs (109 for a full list), 5 cycles for length 0 and ``l + 10`` before the base time. From the
time sample to the fill it takes at most 86 cycles.

.. list-table:: Restart of every record after a jump, measured
   :header-rows: 1

   * - build
     - records
     - longest, cycles
     - bound ``2 * NumGates * GateRestartCycles``
   * - large
     - 64
     - 6,977
     - 16,384
   * - small
     - 16
     - 1,729
     - 4,096

The figures are the longest time from a jump pulse to the last record's restart, with every
list of length 16, scrub and a checksum walk running and reads of every record, in ``make
test`` (tests ``stream_gate_large``, seeds 1 and 2, and ``stream_gate``, seeds 1 to 3).

Divider
^^^^^^^

``wg_gate_divider`` is a restoring shift-subtract divider for a 64-bit dividend and a 36-bit
divisor. It takes one quotient bit a cycle for 64 cycles and keeps only the remainder and
whether any quotient bit was 1. Each step is one 37-bit subtract. The restart engine is its
only user, and an abort stops it.

RAM map
^^^^^^^

.. list-table::
   :header-rows: 1

   * - RAM
     - data + check bits x words
     - address
     - large build
   * - configuration
     - 73 + 8 x ``2 * NumGates``
     - ``{view, gate}``
     - 81 x 64, fakeram 64x28, 3 x 1 tiles
   * - list
     - 37 + 7 x ``2 * NumGates * L``
     - ``{view, gate, entry}``
     - 44 x 1024, fakeram 256x64, 1 x 4 tiles

Words are stored as their command images. The small build keeps its configuration RAM in flops
(1,296 bits) and maps its list to one 256x64 tile. The configuration RAM serves the restart
engine first and maintenance in the cycles left. The list RAM serves the sequencer, then the
restart engine, then maintenance.

Maintenance
^^^^^^^^^^^

``wg_gate_maint`` follows ``wg_policer_maint``. It writes the boot image (both RAMs 0 in both
banks, paced by the list RAM), then runs one job at a time: a host command, SYNC, a checksum
walk step or a scrub step, one word at a time in the RAM cycles that the sequencer and the
restart engine leave free.

* Target 0 is the configuration at index ``g``, target 1 the list entry at ``g * L + i``.
  ``TBL_READ`` reads the bank that ``CMD_VIEW`` names. ``TBL_WRITE``, ``TBL_REPAIR`` and
  ``TBL_FILL`` write the shadow bank of the cycle the job starts, and an epoch change before a
  word's write ends the command with ``ST_PROTECT``.
* ``ST_BAD_INDEX`` for another target or op, or an index or fill range outside the target.
  ``ST_BAD_VALUE`` for a list image with an interval under ``GateMinNs`` or a configuration
  image with a length above ``L``, checked before the first write. The index is checked first.
* SYNC copies every configuration word, then every list word, from the active into the shadow
  bank and skips an uncorrectable word.
* The walk reads the shadow bank, every configuration word and then every list word, into a
  ``wg_crc_walk`` with item lengths of 10 and 5 bytes.
* Scrub reads every word of both banks of the configuration RAM, then of the list RAM, and
  writes back a corrected word. Only scrub counts in ``ecc_corr_o`` and ``ecc_uncorr_o``.
  Reads by scrub, the walk and commands report an uncorrectable word in ``ue_evt_o``. The
  sequencer and the restart engine report nothing, as lookups do not.

Assertions
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - module
     - assertions
   * - ``wg_stream_gate``
     - reads and sets in range, reads after init, one owner of the list RAM a cycle, list writes
       only by maintenance, no engine before init, a set lands after a clear
   * - ``wg_gate_records``
     - a take only of a pending record, fills and drops only of the held record, one held
       record, advances and stalls only of valid records, no fill and advance of one record in
       one cycle; in simulation every touched record leaves the engine within
       ``2 * NumGates * GateRestartCycles`` cycles of its last touch (``RestartInTime_A``), and a
       valid record holds its edges in time order
   * - ``wg_gate_sequencer``
     - no record visited while its advance is in flight, the next entry below the list size
   * - ``wg_gate_restart``
     - the walk stays below the length, the divider busy only in its state, list data only when
       expected, a take only when idle
   * - ``wg_gate_divider``
     - nonzero divisor, start when idle, remainder below the divisor
   * - ``wg_gate_lookup``
     - edges reached in order for a valid record, no priority value in the restart state
   * - ``wg_gate_maint``
     - as ``wg_policer_maint`` (command held and answered once, writes to the shadow bank,
       walk reads of the shadow bank, accesses granted), and every written image within the
       rules

Unit test
^^^^^^^^^

``stream_gate`` runs on the small build and ``stream_gate_large`` runs the same bench on the
large one. The bench checks every verdict against a model of the ideal schedule written from
the interface specification, and every restart flag against the events that may have set it:

* random lists of 1 to 16 entries with intervals from ``GateMinNs`` to 2^32 - 1 ns, mixed
  states and priority values, and base times in the past, the future, at 0 and close to 2^64;
* reads in most cycles, half of them within 2 ns of a schedule edge on either side, and some
  with a lookback of up to four times ``GateMinNs``;
* ``INCR`` of 2.5 ns, 2.5 ns with +100 and -100 ppm, and 3 ns; steps and adjusts in both
  directions with reads in flight, in the jump cycle and across a wrap of the low time word;
* writes, fills, repairs and SYNC of the shadow bank during reads, which may give the old or
  the new schedule or the restart state until the command ends;
* commands and their status, write protection, ``ST_PROTECT`` under an epoch change, the walk
  checksum against a CRC-32 of the specification's byte order, single and double bit errors in
  both RAMs with scrub, repairs, and lists with an unwritten entry below the length;
* the sticky flags, with sets beside a flip clear, and the divider against the remainder
  operator.

A restart verdict passes only while the record restarts within its bound, on a stale
generation, or for a completion time outside the intervals that a record must hold. Every
other verdict must equal the ideal schedule.

Flow meters
~~~~~~~~~~~

A meter check rides the lookup pipeline like a policer check. The stream
stage presents it in t0 + ``OfsMeterCheck`` (26) for a lookup whose filter
names a meter, and it confirms or cancels it in t0 + ``OfsStreamCommit``
(35), when the ACL result, the blocked flag and the gate are known. The
meter registers its color in t0 + ``OfsMeterResult`` (40), and a red
committed check of a meter with ``mark_all_red`` sets the meter's flag in
that same cycle.

``wg_flow_meter`` holds the configuration of both views (``meter_cfg_t``,
133 bits, address ``{view, meter}``) in one banked SECDED RAM and the
shared state (``meter_state_t``, 256 bits) in another. One
read-modify-write pipeline serves checks, frame-end charges, closes, the
background sweep, host state reads and repairs, with forwarding between
operations on one meter. It is the policer's pipeline with a second bucket,
and its issue rule is the policer's, so the frame end can rely on the same
refusal bounds.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``epoch_i``, ``time_i[63:0]``
     - in
     - active epoch and timebase (integer ns)
   * - ``chk_valid_i``, ``chk_i`` (``meter_check_t``)
     - in
     - check in t0 + 26, at most one per slot; ``yellow_in`` is the
       frame's DEI, taken only when the view's ``color_aware`` is set
   * - ``commit_i``
     - in
     - t0 + 35 of a check: 1 applies it, 0 cancels it (refill only); never
       1 for a check with ``test``
   * - ``res_valid_o``, ``res_o`` (``meter_result_t``)
     - out
     - t0 + 40 of every check; ``cfg_ue`` makes the decision safe and the
       check changes nothing
   * - ``res_drop_yellow_o``
     - out
     - with ``res_o``: the color is yellow and the check's view has
       ``drop_yellow``, for test lookups as for traffic
   * - ``chg_valid_i``, ``chg_ready_o``, ``chg_i`` (``meter_charge_t``)
     - in/out
     - frame-end charge or close, taken when both are high
   * - ``flip_clear_i``, ``flip_view_i``
     - in
     - b + 34 of a flip, and the newly active view
   * - ``red_vec_o[NumMeters]``
     - out
     - mark-all-red flags, for ``METER_RED``
   * - command port, table 12
     - in/out
     - as every table, with ``scrub_en_i``, the walk ports (checksum 12),
       ``init_done_o``, ``ecc_corr_o``, ``ecc_uncorr_o`` and
       ``ue_evt_valid_o``, ``ue_evt_o`` (``ue_loc_t``)

Pipeline
^^^^^^^^

``wg_meter_pipe`` reads the configuration word and the state word of an
operation in the same cycle s0 and writes the state word back in s9. An
operation issues only when no other issued in the cycle before and none in
the cycle nine earlier, so the state RAM's one port serves both the read and
the write, and two operations of one meter are always at least two cycles
apart. That leaves two cycles for the token loop of s7 and s8.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - s0
     - both RAMs read
   * - s1
     - last update and error state of the youngest older operation of the
       same meter still in flight (s3 to s9) selected
   * - s2
     - words corrected; flags (writes, empty buckets, refill) fixed; bursts
       clamped to 2^31 - 1; capped elapsed time from a 32-bit subtract and
       high-word compares
   * - s3 to s6
     - ``cir`` x elapsed and ``eir`` x elapsed, each as four partial
       products (16 x 16 and 16 x 9 bits) summed over three stages
       (``wg_meter_product``)
   * - s7
     - every outcome of the refill as a low word with its carry and a high
       word without it: the committed sum, the excess sum alone and with the
       committed overflow, and the difference of each from its cap, its
       reservation and the byte count; whether the excess tokens are above
       their cap; reservations plus the check's bytes and minus the charge's
       reservation, saturated
   * - s8
     - carries added; committed cap, overflow into the excess bucket,
       excess cap, color, reservation, byte and flag updates picked
   * - s9
     - state word written; check outcome and host reply handed on
   * - s1 to s7
     - a stage takes the buckets of an operation of the same meter that
       writes in this cycle, because it read the RAM before that write

The refill follows the specification's rule in two steps. s7 forms both
candidates for the excess bucket, with and without the overflow
``Tc + cir * e - cbs * 2^32``, because the committed cap is only decided in
s8. The overflow's low word is that of the committed sum, so the coupled
candidate sums four low words and carries up to 3 into its high word. All
high words are 35 bits wide, which holds the coupled sum of two full buckets
and both products. An excess bucket already above its cap (after a flip to
a view with a smaller ``ebs``, or a check of the other view) keeps its
tokens and is neither raised nor lowered to the cap. A frame enters yellow
when the view's ``color_aware`` is set and ``yellow_in`` is 1, and the
mark-all-red flag read with the commit turns every color red.

Check timing
^^^^^^^^^^^^

A check is held from t0 + 26 and issues in t0 + 28, or in t0 + 29 when a
state write takes t0 + 28. Its s8 therefore falls in t0 + 36 or t0 + 37,
after the commit of t0 + 35, which is registered. The flag of the check's
meter is registered in the commit cycle too, so a lookup sees every flag set
before t0 + 35, and the clear of b + 34 reaches the first lookup of the new
epoch. The outcome is held until t0 + 40. No other operation issues while a
check waits.

A committed check that passes (green, or yellow without ``drop_yellow``)
adds its ``bytes`` to the reservation of its color's bucket and answers
``reserved``. A committed red check of a view with ``mark_all_red`` sets
the flag in t0 + 40. A test check refills the meter and gets the same color
as traffic would, but it is never committed. A check whose configuration
word is uncorrectable answers ``cfg_ue`` with red and writes no state. A
check of a meter index at or beyond the build's count writes nothing and
answers green without ``reserved``, as no meter would.

Charges, closes and the sweep
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Charges and closes enter a FIFO of 8 and issue when nothing of higher
priority does (check, host state access, sweep). A charge refills with the
active view's configuration and takes its reservation from the bucket that
``excess`` names, saturating at 0. With ``with_bytes`` it also subtracts
the byte count from that bucket's tokens. A charge of a meter beyond the
build's count is dropped.

The sweep refills one meter every 64 cycles, which covers 128 meters in
8,192 cycles (20.5 us), far inside ``MeterSweepNs`` (2^20 ns). The longest
gap between two sweeps of one meter was 5,133 ns in the small build and
20,493 ns in the large one (``make test``, tests ``flow_meter`` and
``flow_meter_large``).

The issue rule, the check period, the sweep period and the host access
pace (a host state access at most every 11 cycles, because the sequencer
waits for each result) are those of the policer, so its bounds hold
unchanged: a waiting charge is refused for at most ``ChargeStall`` = 12
cycles in a row, and while the FIFO holds charges at least ``ChargeTakes``
= 11 of them issue in any ``ChargeSpan`` = 58 cycles. ``make
policer-stall`` enumerates that rule and gives 12 and 11. ``wg_flow_meter``
asserts both figures in simulation (``ChargeRefusedBound_A``,
``ChargeTakeRate_A``). In the ``flow_meter`` and ``flow_meter_large`` unit
tests (``make test``, six runs) a burst of 26 charges in consecutive cycles
beside four checks drains in 62 to 64 cycles, with ``chg_ready_o`` low for
at most three cycles in a row. With a charge offered in every cycle for
5,000 cycles beside a check in every slot and host state reads one after
another, a charge was refused for at most 12 cycles in a row (one run of
six reached the bound) and at least 12 were taken in any 58 cycles.

Mark-all-red flags
^^^^^^^^^^^^^^^^^^

The flags are one flop per meter, reset to 0 and shared by both views. A
flop copy of every configuration word's ``clear_at_act`` bit is kept for
both banks beside the RAM. It is written with every configuration write of
the sequencer (boot image, write, fill, repair, SYNC and scrub write-back),
so it always matches the stored word. In a cycle with ``flip_clear_i`` the
flags of every meter whose copy for ``flip_view_i`` is set are cleared, and
a set in the same cycle lands after the clear.

Maintenance
^^^^^^^^^^^

``wg_meter_maint`` writes the boot image (configuration 0 in both banks,
every bucket empty with its last update at the boot time), then serves host
commands, SYNC, the checksum walk and scrub of both configuration banks, one
word at a time in cycles without a pipeline read. Host state reads and
repairs go through the pipeline. A state repair empties both buckets and
sets the last update to the time of its issue, whatever the image. A state
write or fill answers ``ST_PROTECT``. The walk feeds each shadow word to the
CRC as 17 little-endian bytes, bits 133 to 135 zero.

Error counting follows the policers. A configuration word counts when scrub
reads it. A state word counts each time a check, charge, close, sweep step
or host read takes it from the RAM rather than from an operation in flight.
An uncorrectable state word is emptied before use (so a check of it gives
red) and rewritten by every operation but a host read, and the pipeline
reports it to the log (target 1) unless a check found it.

Assertions
^^^^^^^^^^

``wg_flow_meter`` asserts the check spacing (``CheckPerSlot_A``), the
result latency both ways (``CheckResultLatency_A``,
``ResultOnlyForCheck_A``), the issue window after the commit
(``CheckWaitsCommit_A``, ``CheckIssued_A``, ``CheckDone_A``), that no test
check is committed (``TestNeverCommitted_A``), that a flag is set only with
a red result of an index in range (``RedSetOnlyRed_A``,
``RedSetInRange_A``), a held charge (``ChargeHeld_A``), one issue a cycle
(``OneIssue_A``), the state RAM port (``StatePort_A``, ``InitQuiet_A``),
the event sources apart (``EventsApart_A``, ``CountsApart_A``) and the
two charge bounds. ``wg_meter_pipe`` asserts free issue and spacing
(``IssueFree_A``, ``NoAdjacentOps_A``, ``WriteNotRead_A``), the index
range and the apply-stage forward (``ApplyHitDone_A``).

Verification
^^^^^^^^^^^^

The unit tests ``flow_meter`` (small build, four seeds) and
``flow_meter_large`` (large build, two seeds) of ``make test`` check every
outcome, state read, flag and event against a two-bucket model written from
the specification. The model takes the order and the time of each operation
from the meter's issue port and checks that they keep the specification's
rules (the check refills with the time of t0 + 26, non-check operations use
the active view and the time of their issue, a charge issues less than 256
cycles after its offer). The tests cover color-blind and color-aware
checks, coupling on and off, ``drop_yellow``, ``mark_all_red`` with and
without ``clear_at_act`` across flips (including the lookup dispatched at
the flip and a set in the clear cycle), charges and closes in either order with checks, reservations
back to zero after traffic, back-to-back operations of one meter, the
sweep, an excess bucket above its cap, timebase steps, flipped state and
configuration bits, commands, the walk checksum against a CRC-32 of the
model's bytes, and SYNC.

``flow_meter_accuracy_plus`` and ``flow_meter_accuracy_minus`` run two
1 ms windows with the timebase increment trimmed by +100 and -100 ppm:
eight committed buckets, then eight excess buckets fed by frames with DEI
set, at 1, 10, 100 and 1,000 Mb/s with 64- and 1,518-byte frames and a
burst of two maximum frames. Every bucket admitted within its allowance.
The worst error was 1,393 bytes, 91.8% of the allowance of one maximum
frame, at 1 Mb/s with 1,518-byte frames in both trims, where a full bucket
admits a third frame on its last tokens (``make test``).

Synthesis of the unit alone in the large build (``make
build/synth/units/wg_flow_meter/summary.tsv``) gave 28,295 cells and 10
macros, with an estimated 508 ps to spare at the 2.5 ns period on a path of
s7. In the synthesized netlist the latest path (391 ps of slack) is the
first partial product of the refill, the latest path of the token loop
ends in s7 with 413 ps, and s8 keeps 578 ps.

Frame end
~~~~~~~~~

``wg_frame_end`` still pairs every Ethernet frame end with the decision of
its header, and the record of a release entry now carries the stream
outcome as well. From it the unit gives each port's end verdict, sends the
meter charge or close of a decision that reserved in a meter, and sends the
SDU count of a frame whose stages ran. Every port has its own
``wg_end_verdict``, built with the port's fixed delay ``D``. The decision
input is unchanged (every traffic decision in t0 + 52, taken by the release
line or not), and the unit now also reads the stream fields of
``decision_t``.

.. list-table:: New ports of ``wg_frame_end``
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``end_valid_o[NumEth]``, ``end_discard_o[NumEth]``
     - out
     - end verdict in ``f + D`` of frame end ``f``, from a register
   * - ``blk_set_valid_o[NumEth]``, ``blk_set_filter_o[NumEth][7:0]``
     - out
     - block request in ``f + D``, to ``set_valid_i`` and ``set_filter_i``
       of ``wg_stream_filter``
   * - ``mchg_valid_o``, ``mchg_ready_i``, ``mchg_o`` (``meter_charge_t``)
     - out
     - to ``chg_valid_i``, ``chg_ready_o`` and ``chg_i`` of
       ``wg_flow_meter``
   * - ``sdu_valid_o``, ``sdu_ready_i``, ``sdu_o`` (``filter_count_t``)
     - out
     - to ``sdu_valid_i``, ``sdu_ready_o`` and ``sdu_i`` of
       ``wg_stream_filter``

.. list-table:: Record fields added
   :header-rows: 1

   * - field
     - meaning
   * - ``metered``, ``meter``, ``excess``, ``meter_reserve``
     - meter send still to make (``stream.meter_reserved``), the meter, the
       bucket that holds the reservation and the reserved bytes
   * - ``sdu``, ``filter``
     - SDU count still to send (``stream.matched``) and the filter
   * - ``max_sdu_en``, ``max_sdu``, ``block_oversize``
     - length check of the filter in the view of the lookup's tag
   * - ``by_end``
     - the record was ended by a frame end, whatever its FCS
   * - ``discard``
     - the verdict drops the frame, which also picks the SDU counter
   * - ``verdict_wait``, ``verdict_index``
     - a verdict is queued ahead of the decision, and its queue slot

Verdict queue
^^^^^^^^^^^^^

A frame end that pairs with a header pushes one verdict. When the header
holds a release entry, the verdict enters a queue of ``Depth`` =
``ReleaseDepth`` + 1 = 5 slots, each holding ``discard``, ``block``, the
filter and the cycle in which it is due. The verdict of a lost header always
keeps its frame, so it needs no fields and enters a delay line of ``D`` - 1
one-bit flops instead.

.. list-table:: ``wg_end_verdict``
   :header-rows: 1

   * - parameter or port
     - dir
     - meaning
   * - ``Delay``
     - parameter
     - the port's ``D``, 3 or more (a generate check refuses less)
   * - ``push_i``, ``push_record_i``
     - in
     - a frame end that pairs with a header, and whether that header holds
       a release entry
   * - ``push_discard_i``, ``push_block_i``, ``push_filter_i[7:0]``
     - in
     - the verdict, when the decision is already known, otherwise 0
   * - ``push_index_o[2:0]``
     - out
     - the slot that a push in this cycle writes
   * - ``set_i``, ``set_index_i[2:0]``, ``set_discard_i``, ``set_block_i``,
       ``set_filter_i[7:0]``
     - in
     - the decision of a verdict that was queued before it
   * - ``end_valid_o``, ``end_discard_o``, ``blk_set_valid_o``,
       ``blk_set_filter_o[7:0]``
     - out
     - verdict and block request, registered

Five slots are enough at any frame rate. Take the queued verdicts at a push
in cycle ``t``, the new one included, with frame ends ``f1 < ... < fk``. A
verdict leaves in ``f + D - 1``, so ``f1 >= t - D + 1``. A frame end in the
cycle of a header belongs to that header, so the header of frame ``i + 1``
completed after ``fi``, and the headers of frames 2 to ``k`` all completed
between ``t - D + 2`` and ``t``. An entry is taken again at least
``D + 1`` cycles after its last allocation, so these ``k - 1`` headers hold
different entries and ``k`` is at most ``ReleaseDepth`` + 1. The header of
frame 1 may have left the release line long before, because its frame was
long, and that is why the queue has one slot more than the release line.
``VerdictQueueFree_A`` watches the bound.

Lost headers are not bounded that way. Above the rated rate a port can lose
a header in every cycle (one-cycle frames against a full release line), so a
queue for them would need ``D`` slots with their due cycles. The delay line
takes 2,870 flops in the large build (8 x 319 + 2 x 159), 764 in the small
one and 254 in the formal one.

Pulse timing
^^^^^^^^^^^^

``wg_end_verdict`` counts cycles in ``now_q``, ``clog2(D)`` bits wide. A push in
cycle ``f`` stores ``now_q + D - 1`` as the slot's due cycle. The head
leaves when its due cycle equals the counter, in ``f + D - 1``, and loads
the output registers, so ``end_valid_o`` and ``end_discard_o`` are high in
``f + D``. A slot lives for at most ``D - 1`` cycles, fewer than the
counter's range, so the compare never matches a wrapped value early. All
verdicts of a port share one delay, so they leave in push order and only
the head needs a compare.

A lost header's push enters bit 0 of the line at the end of ``f``, bit
``D - 2`` is high in ``f + D - 1``, and it loads the same ``end_valid_o``
register with ``end_discard_o`` low. A port ends at most one frame a cycle,
so a queue pop and a line output never fall in one cycle
(``VerdictAlone_A``).

The block request leaves the same register stage in ``f + D`` with the
filter of the verdict. ``wg_stream_filter`` ORs the requests of all ports
into its flags at the end of that cycle, so a lookup reads the flag from
``f + D + 1``, as the specification's set in ``f + D`` requires. The
header's descriptor leaves at ``c + D``, no later than ``f + D``, so the
queue manager never gets a verdict before the descriptor of its frame.

Pairing with the decision
^^^^^^^^^^^^^^^^^^^^^^^^^

A decision comes at least 59 cycles after its header, and one that the
release line takes comes no later than ``c + D - 1``, which is at most
``f + D - 1``. A frame end that comes less than 59 cycles after its header
therefore always precedes its decision, and a taken decision comes no
later than the cycle in which its verdict leaves the queue.

.. list-table::
   :header-rows: 1

   * - case at the frame end ``f``
     - verdict
   * - the record knows its decision, or a decision matches it in ``f``
     - pushed with its discard bit, formed in ``f`` from the record and
       ``fe_bytes_i``. A decision of cycle ``f`` gives ``max_sdu`` straight
       from ``dec_i``
   * - the decision is still to come (the open header, or a header that
       completes in ``f``)
     - pushed with discard 0. The record sets ``verdict_wait`` and keeps
       ``push_index_o`` and the byte count, and the matching decision writes
       discard, block and filter into that slot through ``set_i``
   * - the decision comes in ``f + D - 1``
     - the set of that cycle is forwarded into the head that leaves, so the
       verdict still carries it. Only a header that completed with its
       frame end (``c = f``) can decide that late
   * - the header overruns before its decision
     - the overrun clears ``verdict_wait`` and the queued verdict keeps the
       frame. A decision of the due cycle matches no record, as before
   * - the header was lost
     - delay line, keeps the frame
   * - ``fe_fcs_ok_i`` low
     - as with a good FCS, and only the charges become closes
   * - orphan (flag clear and no header in ``f``)
     - no verdict, and ``fe_orphan_o[p]`` as before
   * - before ``open_i``
     - ignored

A close by the next header or the timeout ends the record without a frame
end, so it gives no verdict and leaves ``by_end`` at 0.

``VerdictSetLive_A`` checks that a set always names a slot still queued.
The slot cannot be taken again before the set, because a slot is freed only
by its own pop, and a taken decision comes no later than the pop cycle.

Discard and block
^^^^^^^^^^^^^^^^^

The verdict drops the frame when ``matched`` and ``max_sdu_en`` are set and
the frame end's byte count is above ``max_sdu``. The stream stage gives
``matched`` and the length fields only when the stages ran, so a frame
without a stream, a lost header and an overrun keep their frames. A decision
that turned safe after its stages ran keeps those fields (see `Resolve`_)
and can still drop an oversize frame. The record's ``discard`` is formed by
the same rule in the same cycle as the verdict's, so the SDU count always
agrees with the pulse. A discard verdict whose ``block`` is set raises
``blk_set_valid_o[p]`` with its filter. Several ports can block in one
cycle, and the filter takes them all.

Meter sends and SDU counts
^^^^^^^^^^^^^^^^^^^^^^^^^^

A record with ``metered`` sends one ``meter_charge_t`` once its outcome and
its end are known. After a frame end with a good FCS it is a charge with the
byte count, and otherwise a close of ``meter_reserve`` alone, from the
bucket that ``excess`` names. A reserving decision that matches no waiting
record (its entry overran, or it came in its due cycle) gives its
reservation back through a meter late-close register of its port, filled in
the same cycle as the policer's late close when the decision was charged as
well.

A record with ``sdu`` and ``by_end`` sends one ``filter_count_t`` with
``passing_sdu`` or, when ``discard`` is set, ``not_passing_sdu``. The
overrun clears ``sdu`` and ``metered`` with the policer fields, and a close
sends no SDU count. The specification leaves open whether an overrun frame
or a frame closed without a frame end counts as passing SDU, and the stream
model accepts either.

Each of the four sends has its own ``wg_rr_arbiter`` over the ports and its
own output register, enabled when that register is empty or taken. A port
offers its spill register first, then its late-close register (charges and
meter charges only), then its lowest record. The spill register holds all
four sends of the record that a header displaces, and a record is freed when
all four have left.

Grant waits and the spill register
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The new sends add no new kind of completion. Every send of a record
completes in the cycle in which the record has both its outcome and its
end, and a meter late close completes at its decision, as a policer late
close does. The completions of a port are therefore still at
least 59 cycles apart, and a third comes at least 59 + ``R`` cycles after
the first. The flow meter has the policer's issue rule and FIFO, so a meter
send is refused for at most ``ChargeStall`` cycles in a row and taken at the
rate ``ChargeTakes`` in ``ChargeSpan``, and the filter counters refuse an
SDU count for at most ``CountStall`` cycles in a row (see `Counters`_).

.. list-table:: Longest wait for a grant ``G`` (cycles)
   :header-rows: 1

   * - build
     - charges
     - meter sends
     - counts
     - SDU counts
   * - large
     - 60
     - 60
     - 50
     - 50
   * - small
     - 52
     - 52
     - 20
     - 20
   * - formal
     - 26
     - 26
     - 10
     - 10

No new ``G`` exceeds that of the charges, so the spill-register argument
holds for each arbiter unchanged. A send waits at most ``2G`` (120 cycles in
the large build, below ``D``), and at most ``max(G, 2G - 59)`` (61) after a
completion at a decision, below ``R``. ``SpillFree_A``, ``LateCloseFree_A``
and ``MeterLateCloseFree_A`` therefore still hold. A meter send reaches the
meter's issue within ``2G`` + 71 cycles, as a charge does (191 in the large
build), and an SDU count reaches the counters' issue within ``2G`` + 5
(105), both inside the 256 cycles of the specification.

The proofs of ``make formal`` cover the new sends.
``frame_end_spill_wait`` proves, in the formal build, the grant waits of all
four arbiters under the refusal bounds, with the meters refusing like the
policer and the filter counters like the rule counters.
``frame_end_spill_free`` proves ``SpillFree_A``, ``LateCloseFree_A`` and the
meter late close's property from those waits and the decision pace, and it
counts the two late-close registers of a port as one source, because one
decision fills both. ``frame_end_spill_small`` (``make formal-slow``)
repeats both for the small build. The harness ties the byte counts to 0 and
leaves the verdict outputs open, so the proofs say nothing about the
verdict. The refusal bounds of the meter and of the filter counters are
asserted in simulation only (``ChargeRefusedBound_A``,
``ChargeTakeRate_A``, ``SduRefusedBound_A``). Unlike those of the policer
and the rule counters, they are not proved on their own RTL.

Assertions
^^^^^^^^^^

Every assertion of the two files is a simulation assertion, which the
proofs restate in their harness where they need one.

.. list-table::
   :header-rows: 1

   * - assertion
     - unit
     - property
   * - ``VerdictQueueFree_A``
     - ``wg_end_verdict``
     - a push finds a free slot, or the head leaves in the same cycle
   * - ``VerdictAlone_A``
     - ``wg_end_verdict``
     - a pop and a delay-line output never fall in one cycle
   * - ``VerdictSetLive_A``
     - ``wg_end_verdict``
     - a set names a slot still queued
   * - ``VerdictWaitsUnknown_A``
     - ``wg_frame_end``
     - a record with ``verdict_wait`` is busy and has no outcome yet
   * - ``VerdictWaitsEnded_A``
     - ``wg_frame_end``
     - a record with ``verdict_wait`` was ended by a frame end
   * - ``MeterLateCloseFree_A``
     - ``wg_frame_end``
     - a meter late close finds its register empty, or its content granted
       in the same cycle
   * - ``MeterChargeHeld_A``, ``SduCountHeld_A``
     - ``wg_frame_end``
     - a refused meter send or SDU count holds its data

The ``frame_end`` and ``frame_end_formal`` unit tests check every verdict,
meter send and SDU count against their event model, fill the verdict queue
of every port and drive a decision in the cycle before its verdict (see the
test plan).

Host port, epoch controller and timebase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The command ports and ECC pulses of ``wg_host_regs`` are ``NumTableIds``
wide, so tables 9-12 take bits 9-12 of the vectors. ``wg_host_walk`` takes
the thirteen walks as one vector by checksum index, and SYNC is issued to
all thirteen command ports and ends when each has answered. A locked table
command that arrives while SYNC runs is refused at once, because the
command engine would otherwise hold it until SYNC ends and then perform it.
The new ports are:

.. list-table::
   :header-rows: 1

   * - unit
     - port
     - dir
     - connects to
   * - ``wg_timebase``
     - ``jump_o``, ``jump_gen_o[7:0]``
     - out
     - the gate, every Ethernet parser and the register file; the jump
       pulse and the increment of ``JUMP_GEN`` come in the first cycle of
       the stepped or adjusted time
   * - ``wg_eth_parser``
     - ``time_lo_i[31:0]``, ``jump_gen_i[7:0]``
     - in
     - the timebase; latched into the request in the completion cycle
   * - ``wg_epoch_ctrl``
     - ``flip_clear_o``, ``flip_view_o``
     - out
     - the filter, gate and meter; a pulse in ``b + FlipClearDelay`` with
       the newly active view
   * - ``wg_host_regs``
     - ``stream_walk_done_i[4]``, ``stream_walk_crc_i[4]``,
       ``stream_walk_ue_i[4]``
     - in
     - the walks of tables 9-12
   * - ``wg_host_regs``
     - ``filter_blocked_i``, ``gate_closed_i``, ``meter_red_i``,
       ``gate_restart_i``, ``jump_gen_i``
     - in
     - the flag vectors, the gate's restart status and ``JUMP_GEN``
   * - ``wg_irq``
     - ``block_rise_i``, ``close_rise_i``
     - in
     - the filter's and the gate's flag rise, for ``IRQ_STREAM``


Top level
---------

``wg_top`` ports (``NumEth``, ``NumCan`` and ``NumPorts`` from the build):

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock, asynchronous active-low reset
   * - ``eth_tdata_i[NumEth][63:0]``, ``eth_tkeep_i[NumEth][7:0]``, ``eth_tlast_i[NumEth]``, ``eth_tvalid_i[NumEth]``, ``eth_tready_o[NumEth]``
     - in/out
     - header snoops
   * - ``eth_fe_valid_i[NumEth]``, ``eth_fe_bytes_i[NumEth][15:0]``, ``eth_fe_fcs_ok_i[NumEth]``
     - in
     - frame-end sideband
   * - ``can_valid_i[NumCan]``, ``can_ready_o[NumCan]``, ``can_rec_i[NumCan]`` (``can_fields_t``)
     - in/out
     - CAN records
   * - ``desc_valid_o[NumPorts]``, ``desc_o[NumPorts]`` (``desc_t``)
     - out
     - decisions
   * - ``end_valid_o[NumEth]``, ``end_discard_o[NumEth]``
     - out
     - end verdicts
   * - ``s_axil_*``
     - in/out
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awaddr``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``,
       ``bvalid``, ``bready``, ``araddr``, ``arvalid``, ``arready``,
       ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``m_axi_*``
     - in/out
     - AXI4 write master, 64-bit address, 128-bit data (``awid[3:0]``,
       ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``,
       ``bid``, ``bresp``, ``bvalid``, ``bready``)
   * - ``irq_o[NumIrq]``
     - out
     - one level line per cause, index as ``irq_cause_e``
