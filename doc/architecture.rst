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
     - queue not full, and the tail handle; valid in every cycle. A handle is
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
       and the SYNC fan-out to every table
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

Both arbiters of ``wg_frame_end`` and the source choice of ``wg_log_rec``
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
