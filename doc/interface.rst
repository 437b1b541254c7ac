Interface specification
=======================

Wight-ACL takes the header of every frame from its Ethernet and CAN ports and
gives each one a decision descriptor a fixed number of cycles later. A
decision is the merge of a ternary ACL scan, a route lookup and the per-epoch
default policy. Two epoch views of every table exist. The host writes only
the shadow view and switches the views at one timebase instant. This note
specifies what is seen at the ports and registers. It is written so that a
transaction-level reference model and top-level tests can be built from it
alone. Struct and enum names are those of ``wg_pkg``. The microarchitecture
is described in ``architecture.rst``.

All numbers are decimal unless written in hexadecimal (``0x``). Bit ranges
are ``[msb:lsb]``. A packed struct is listed from its most significant field
down, as in ``wg_pkg``. A byte sequence of a multi-byte value is little-endian
(byte 0 holds bits 7:0) unless a field is said to be in network order.

Builds
------

One RTL serves three builds, chosen by the ``Build`` parameter of
``wg_top``.

.. list-table::
   :header-rows: 1

   * - item
     - large
     - small
     - formal
   * - 1G Ethernet ports
     - 0-7
     - 0-3
     - 0-1
   * - 2.5G Ethernet ports
     - 8-9
     - none
     - none
   * - CAN ports
     - 10-25
     - 4-11
     - 2-3
   * - ``NumEth``, ``NumCan``, ``NumPorts``
     - 10, 16, 26
     - 4, 8, 12
     - 2, 2, 4
   * - calendar slots of 16 cycles
     - 16
     - 8
     - 4
   * - ACL rules (lanes x rows)
     - 256 (16 x 16)
     - 64 (4 x 16)
     - 8 (1 x 8)
   * - buckets per way, label tables and FDB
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
   * - policers, rule counters
     - 256
     - 64
     - 4

The formal build exists only for the proofs (4 ports, 8 rules). It follows
every rule of this note at its own sizes. The hashed tables and trie pools of
the large and small builds hold two disjoint full rated sets, one per view,
so the whole policy can be replaced in one activation.

Clock and reset
---------------

The block has one clock (``clk_i``, 400 MHz) and one active-low
asynchronous reset (``rst_ni``), synchronized inside for release. Counted
from the cycle ``r`` in which ``rst_ni`` rises, the internal reset is
released in ``r + 2``, which is slot 0, phase 0 of the calendar, and
``time`` is 0 in ``r + 6`` and counts ``INCR`` a cycle from there. After the
internal reset is released, the block initializes its memories (see
`Reset and initialization`_). While ``rst_ni`` is low and until the
initialization ends, no port accepts a transfer: every ``ready`` output is
low, a frame-end pulse is ignored, ``desc_valid_o`` and ``irq_o`` are low and
the AXI4 master drives no ``valid``. The first cycle in which the ports are
open is called the open cycle. A transfer offered in the open cycle is
accepted and served like any other.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - port
     - width
     - dir
     - meaning
   * - ``clk_i``
     - 1
     - in
     - core clock
   * - ``rst_ni``
     - 1
     - in
     - asynchronous reset, active low
   * - ``eth_tdata_i[NumEth]``
     - 64
     - in
     - header snoop data, frame byte 0 in ``tdata[7:0]`` of the first beat
   * - ``eth_tkeep_i[NumEth]``
     - 8
     - in
     - valid bytes of the beat with ``tlast``, contiguous from bit 0
   * - ``eth_tlast_i[NumEth]``
     - 1
     - in
     - last beat of the snoop
   * - ``eth_tvalid_i[NumEth]``, ``eth_tready_o[NumEth]``
     - 1
     - in, out
     - AXI4-Stream handshake; ``tready`` is high in every open cycle
   * - ``eth_fe_valid_i[NumEth]``
     - 1
     - in
     - frame-end pulse, no handshake
   * - ``eth_fe_bytes_i[NumEth]``
     - 16
     - in
     - frame length in bytes including the FCS
   * - ``eth_fe_fcs_ok_i[NumEth]``
     - 1
     - in
     - FCS check passed
   * - ``can_valid_i[NumCan]``, ``can_ready_o[NumCan]``
     - 1
     - in, out
     - CAN record handshake; ``ready`` is high in every open cycle
   * - ``can_rec_i[NumCan]``
     - 156
     - in
     - CAN record (``can_fields_t``)
   * - ``desc_valid_o[NumPorts]``
     - 1
     - out
     - decision pulse, no handshake
   * - ``desc_o[NumPorts]``
     - 76
     - out
     - decision descriptor (``desc_t``)
   * - ``end_valid_o[NumEth]``
     - 1
     - out
     - end verdict pulse, no handshake (see `End verdict`_)
   * - ``end_discard_o[NumEth]``
     - 1
     - out
     - the queue manager must drop the frame; valid with ``end_valid_o``
   * - ``s_axil_*``
     - 16-bit address, 32-bit data
     - in, out
     - AXI4-Lite slave (``awaddr``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
       ``araddr``, ``arvalid``, ``arready``, ``rdata``, ``rresp``,
       ``rvalid``, ``rready``)
   * - ``m_axi_*``
     - 64-bit address, 128-bit data
     - in, out
     - AXI4 write master for the log ring (``awid[3:0]``, ``awaddr``,
       ``awlen``, ``awsize``, ``awburst``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``,
       ``bresp``, ``bvalid``, ``bready``)
   * - ``irq_o[NumIrq]``
     - 1 each
     - out
     - one level line per cause, index as ``irq_cause_e``

Port arrays are packed with index 0 first. CAN record ``k`` belongs to port
``NumEth + k``.

Frames, headers and decisions
-----------------------------

The header of an Ethernet frame completes in the cycle in which its snoop
beat with ``tlast`` is accepted. The header of a CAN frame completes in the
cycle in which its record is accepted. Call that cycle ``c``. Unless the
header is lost (below), the port drives ``desc_valid_o`` for exactly one
cycle, ``c + D``, with the frame's descriptor, where ``D`` is the fixed delay
of the port's class. Decisions of one port leave in header order.

.. list-table:: Fixed delay ``D`` in cycles
   :header-rows: 1

   * - class
     - large
     - small
     - formal
   * - 1G Ethernet
     - 320
     - 192
     - 128
   * - 2.5G Ethernet
     - 160
     -
     -
   * - CAN
     - 4160
     - 1088
     - 192

Every port has a release queue of 4 entries, one per header whose decision
has not left. A header that completes while 4 entries are taken is lost: it
gets no descriptor, it is counted in ``LOST[p]`` in its completion cycle
and it raises ``IRQ_DEC_FAULT``. A lost header makes no lookup request. An
entry is freed in the cycle after its descriptor leaves. Under the rated
traffic (minimum gap on every port) no header is lost.

The snoop
~~~~~~~~~

The snoop carries the frame from the destination MAC address on, without
FCS, cut after 128 bytes (16 beats). Every beat without ``tlast`` must carry
8 valid bytes, and its ``tkeep`` is not used for the length. The snoop length
is ``8 * (beats - 1) + popcount(tkeep)`` of the last beat. Beats after the
16th and before ``tlast`` are accepted and ignored. A snoop shorter than 128
bytes is the whole frame. A snoop of exactly 128 bytes counts as cut, even
when the frame ended there. A beat is accepted only from the open cycle
on, so a beat held valid through initialization is accepted in the open
cycle and starts a header there, as the stream protocol requires.

Frame ends
~~~~~~~~~~

Every Ethernet frame is followed by one frame-end pulse, after its header
completes and before the next header of the port completes. A frame end in
the same cycle as a header completion on its port belongs to that header.
Each Ethernet port keeps one open-header flag. It is set by every header
completion (lost headers included) and cleared by the frame end that follows
or by the open-header timeout. The events are:

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - frame end, flag set
     - pairs with the open header; charges (see `Policers`_ and
       `Rule counters`_); flag cleared
   * - frame end with ``fcs_ok`` low, flag set
     - pairs with the open header and closes it without charge: its
       reservation is released, no rule counter changes, ``FE_FCS`` is
       incremented; flag cleared
   * - frame end, flag clear
     - orphan: discarded, ``FE_ORPHAN[p]`` incremented, whatever its
       ``fcs_ok``
   * - header completes, flag set
     - the previous frame closes without charge, its reservation is
       released, ``FE_MISSING[p]`` incremented
   * - flag set for ``HDR_TIMEOUT`` cycles since the header completed
     - same as the previous row; the timeout is off when ``HDR_TIMEOUT`` is
       0

A frame end that arrives before its header's result exists is held by the
port and charged once the result is known. Its charge and count leave
the port two cycles after the decision is written (``t0 + 54``) or later,
within the window given in `Policers`_. The timeout closes a header that
completed in cycle ``c`` in cycle ``c + HDR_TIMEOUT``, unless a frame end
arrives in that cycle or earlier. A new ``HDR_TIMEOUT`` at or below the age
of an open header closes it in the cycle the new value applies. A frame whose decision is not written
before its due cycle overruns, and if its check admitted it, its
reservation is released at once as by a close. Frame ends that arrive
before the open cycle are ignored and counted nowhere.

A frame end with a failed FCS in cycle ``c`` is counted in ``FE_FCS``, lost
and overrun headers included. The count shows in a read accepted in
``c + 1`` or later, and a clear accepted in ``c`` keeps it, as for a
register write. Its close is held and applied like a
charge, with the same timing, so it releases the reservation of an admitted
frame exactly once and leaves the tokens and the rule counters as they were.

Key queues and the calendar
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completed header becomes a lookup request (``lookup_req_t``) that is
written into its port's key queue ``ParserLat`` = 6 cycles after completion
for Ethernet and ``CanKeyLat`` = 2 cycles for CAN. A key queue holds two
requests. A request that arrives at a full queue is dropped and counted in
``KEYQ_OVF[p]``, unless the head leaves the queue in the same cycle, in
which case the request is kept. A dropped request's release entry then
overruns.

The calendar time-slices the lookup pipeline into slots of 16 cycles. The
first cycle of a slot is its boundary (phase 0). After the internal reset is
released, the calendar starts with slot 0 at phase 0 and runs without stop.
Round ``r`` (counted from 0) is one pass over all slots. At the boundary of
a port slot, the head request of that port's queue is dispatched if it was
written in an earlier cycle. A request written in the boundary cycle waits
for the next occurrence. The CAN slot of round ``r`` serves CAN port
``r mod NumCan`` (counted from the first CAN port), whether or not that port
has a request. A spare slot serves one host test lookup or nothing. The
calendar position can be read in ``CAL_POS``.

.. list-table:: Calendar map (slot: owner)
   :header-rows: 1

   * - build
     - slots
   * - large
     - 0: port 8, 1: port 0, 2: port 9, 3: port 1, 4: port 2, 5: port 8,
       6: port 3, 7: port 9, 8: port 4, 9: CAN, 10: port 8, 11: port 5,
       12: port 9, 13: port 6, 14: port 7, 15: spare
   * - small
     - 0: port 0, 1: spare, 2: port 1, 3: CAN, 4: port 2, 5: spare,
       6: port 3, 7: spare
   * - formal
     - 0: port 0, 1: port 1, 2: CAN, 3: spare

A dispatched lookup carries the epoch register's value in its boundary cycle
(its epoch tag) and reads every table in the view of that tag. A result
written into its release entry in cycle ``due - 1`` or earlier leaves at the
due cycle. A release entry whose result is not present by then (the request
was dropped, or the lookup was late) overruns: the port emits an overrun
descriptor (see `Overrun descriptor`_), ``OVERRUN[p]`` is incremented and
``IRQ_DEC_FAULT`` is raised. A result written in the due cycle or later is
discarded.

Decision descriptor
-------------------

``desc_t``, 76 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [75]
     - ``stream.drop_eligible``
     - passed its flow meter as yellow
   * - [74]
     - ``stream.filter_blocked``
     - dropped by a blocked stream filter
   * - [73]
     - ``stream.gate_closed``
     - dropped by a closed stream gate
   * - [72]
     - ``stream.meter_drop``
     - dropped by a flow meter (red, or yellow with ``drop_yellow``)
   * - [71]
     - ``permit``
     - forward the frame
   * - [70:39]
     - ``egress``
     - egress port mask, bit ``p`` for port ``p``; zero when ``permit`` is 0
   * - [38:31]
     - ``tunnel``
     - tunnel index, 0 for none
   * - [30:28]
     - ``queue``
     - egress queue
   * - [27]
     - ``remark_en``
     - rewrite the DSCP
   * - [26:21]
     - ``remark_dscp``
     - new DSCP
   * - [20]
     - ``mirror``
     - copy to the mirror port
   * - [19]
     - ``log``
     - the action asks for a log
   * - [18]
     - ``epoch``
     - epoch tag of the lookup (active epoch for an overrun)
   * - [17]
     - ``rule_hit``
     - an ACL rule decided
   * - [16:9]
     - ``rule``
     - rule index, 0 when ``rule_hit`` is 0
   * - [8]
     - ``reason.no_match``
     - no rule matched, default action used
   * - [7]
     - ``reason.default_route``
     - route lookup missed, default route used
   * - [6]
     - ``reason.safe``
     - an uncorrectable word was read, safe action used
   * - [5]
     - ``reason.overrun``
     - no result at the due cycle
   * - [4]
     - ``reason.policer_exceed``
     - dropped by a policer
   * - [3]
     - ``reason.lookup_fault``
     - the trie walk met an item outside its view
   * - [2]
     - ``reason.parse.malformed``
     - parser flag
   * - [1]
     - ``reason.parse.truncated``
     - parser flag
   * - [0]
     - ``reason.parse.beyond_window``
     - parser flag

Lookup request
--------------

``lookup_req_t`` is 669 bits. The same image is written into the
``TEST_REQ`` registers for a host test lookup (word ``k`` holds bits
``[32k+31:32k]``).

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [668:661]
     - ``jump_gen``
     - ``JUMP_GEN`` in the header's completion cycle (Ethernet; 0 for CAN)
   * - [660:629]
     - ``time_lo``
     - ``time`` [31:0] in the header's completion cycle (Ethernet; 0 for
       CAN)
   * - [628]
     - ``dei``
     - DEI of the outer tag, 0 when untagged
   * - [627:623]
     - ``port``
     - source port
   * - [622:619]
     - ``handle``
     - release entry in [620:619], and in [622:621] the number of its
       earlier allocations modulo 4 (ignored by a test lookup)
   * - [618:616]
     - ``kind``
     - ``frame_kind_e``: 0 L2, 1 IPv4, 2 IPv6, 4 CAN CC, 5 CAN FD, 6 CAN XL
   * - [615]
     - ``flags.malformed``
     -
   * - [614]
     - ``flags.truncated``
     -
   * - [613]
     - ``flags.beyond_window``
     -
   * - [612:565]
     - ``eth.dst_mac``
     - network order, frame byte 0 in bits [47:40]
   * - [564:517]
     - ``eth.src_mac``
     - network order
   * - [516:515]
     - ``eth.vlan_count``
     - 0, 1 or 2 tags
   * - [514:503]
     - ``eth.vid``
     - outer tag, 0 when untagged
   * - [502:500]
     - ``eth.pcp``
     - outer tag, 0 when untagged
   * - [499:484]
     - ``eth.ethertype``
     - after the tags
   * - [483:356]
     - ``eth.src_ip``
     - network order; IPv4 in bits [31:0]
   * - [355:228]
     - ``eth.dst_ip``
     - network order; IPv4 in bits [31:0]
   * - [227:220]
     - ``eth.ip_proto``
     - IPv4 protocol, IPv6 final next header
   * - [219:214]
     - ``eth.dscp``
     -
   * - [213]
     - ``eth.fragment``
     -
   * - [212]
     - ``eth.non_first_fragment``
     -
   * - [211]
     - ``eth.l4_valid``
     -
   * - [210:195]
     - ``eth.l4_src``
     - TCP or UDP source port
   * - [194:179]
     - ``eth.l4_dst``
     - TCP or UDP destination port
   * - [178:173]
     - ``eth.tcp_flags``
     - URG ACK PSH RST SYN FIN
   * - [172:157]
     - ``eth.length_hint``
     - bytes a policer reserves, 0 when unknown
   * - [156]
     - ``eth.length_exact``
     - the snoop was the whole frame
   * - [155:127]
     - ``can.id``
     - 11-bit identifiers in bits [10:0]
   * - [126]
     - ``can.ide``
     -
   * - [125]
     - ``can.fdf``
     -
   * - [124]
     - ``can.xlf``
     -
   * - [123]
     - ``can.rtr``
     -
   * - [122:112]
     - ``can.dlc``
     - XL: 11-bit length code (bytes - 1)
   * - [111:104]
     - ``can.sdt``
     -
   * - [103:96]
     - ``can.vcid``
     -
   * - [95:64]
     - ``can.af``
     -
   * - [63:0]
     - ``can.data``
     - data byte 0 in bits [63:56]

An Ethernet request has every ``can`` field zero, and a CAN request has every
``eth`` field, flag, ``dei``, ``time_lo`` and ``jump_gen`` zero. A test
lookup's ``time_lo`` and ``jump_gen`` are taken as written. The CAN record is copied as given. Its kind is
CAN XL when ``xlf`` is set, else CAN FD when ``fdf`` is set, else CAN CC.

Ethernet parsing
~~~~~~~~~~~~~~~~

The parser walks the headers of the snoop in order: Ethernet with its tags,
IPv4 with options or the IPv6 fixed header with up to two extension
headers, then the fixed TCP or UDP header. Fields not reached, or that do
not apply to the kind, are zero.

* Bytes 0-5 are the destination MAC, 6-11 the source MAC, 12-13 a type. A
  type of 0x8100 or 0x88A8 is a tag: its TCI gives ``pcp`` (bits 15:13) and
  ``vid`` (bits 11:0) of the first tag, and the next two bytes are the next
  type. At most two tags are parsed, and a tag counts only when both of its
  TPID bytes are in the snoop. The type after the tags is ``ethertype``.
  The L2 header is ``14 + 4 * vlan_count`` bytes.
* ``ethertype`` 0x0800 gives kind IPv4 and 0x86DD kind IPv6 when the whole
  L2 header is in the snoop. Any other type, and a snoop that ends inside
  the L2 header, gives kind L2.
* IPv4: ``dscp`` is TOS[7:2], ``ip_proto`` the protocol byte, and the
  addresses bytes 12-19. Version not 4, IHL below 5 or total length below
  ``IHL * 4`` sets ``malformed``. MF set or fragment offset non-zero sets
  ``fragment``, and offset non-zero sets ``non_first_fragment``. A
  malformed header still gives these fields and bits. The IPv4 header is
  ``IHL * 4`` bytes long, or 20 bytes when IHL is below 5. The L4 header
  starts at ``IHL * 4`` and is parsed only when the header is neither
  malformed nor a non-first fragment.
* IPv6: ``dscp`` is traffic class[7:2], and ``ip_proto`` is the fixed
  header's next header. Version not 6 sets ``malformed``, and then no
  extension header and no L4 header is parsed. Otherwise up to two
  extension headers of types 0, 43, 44, 60 and 51 are walked, with lengths
  ``(len + 1) * 8``, 8 for the fragment header and ``(len + 2) * 4`` for
  AH. Each walked header sets ``ip_proto`` to its next-header value. A
  fragment header with its M flag set or a non-zero offset sets
  ``fragment``, and a non-zero offset sets ``non_first_fragment`` (no L4
  header). A third extension header sets ``beyond_window``, ``ip_proto``
  is its type, and no L4 header is parsed.
* TCP (6) gives the ports and ``tcp_flags`` (byte 13, bits 5:0). UDP (17)
  gives the ports and zero flags. Other protocols give no L4 fields.
  ``l4_valid`` is set when the whole fixed L4 header (TCP 20 bytes, UDP 8
  bytes) lies in the snoop.

Bytes beyond the end of the snoop read as zero, and every field and check
uses them as read. For example, an IPv4 frame that ends right after the
Ethernet header has version 0, so it is both malformed and truncated.

The parse stops at the first header that does not lie wholly in the snoop,
and no later header is parsed. That header sets ``truncated`` if the snoop
is shorter than 128 bytes, or ``beyond_window`` if it is 128 bytes. It
still gives its fields from the bytes that arrived, followed by zeros, with
two exceptions. A cut extension header gives nothing, so ``ip_proto`` keeps
the value that names it and a cut fragment header sets no fragment bits. A
cut TCP or UDP header gives its ports and flags, zero-filled, with
``l4_valid`` 0. A header that would not be parsed anyway (after a
malformed IPv6 header, after a non-first fragment or past a third extension
header) never counts as cut.

``length_hint`` and ``length_exact``:

.. list-table::
   :header-rows: 1

   * - case
     - ``length_exact``
     - ``length_hint``
   * - snoop shorter than 128 bytes
     - 1
     - snoop bytes + 4
   * - 128 bytes, kind IPv4
     - 0
     - total length + L2 header + 4
   * - 128 bytes, kind IPv6
     - 0
     - payload length + 40 + L2 header + 4
   * - 128 bytes, kind L2
     - 0
     - 0 (a policer reserves ``MAX_FRAME``)

The hint is taken from the length field of malformed headers too, and it
saturates at 65535.

ACL key
-------

The 128-bit key (``acl_key_t``) has one of two layouts. Labels come from the
label tables of the lookup's view. A miss gives label 0, and label 0 is
never stored. MAC+VLAN labels are looked up with ``{vid, src_mac}`` and
``{vid, dst_mac}``. IPv4 frames look up both addresses in the IPv4 label
table, IPv6 frames in the IPv6 label table. Frames of kind L2 get IP labels
0.

.. list-table:: ``acl_key_eth_t`` (kinds L2, IPv4, IPv6)
   :header-rows: 1

   * - bits
     - field
   * - [127:120]
     - ``l2_dst_label``
   * - [119:112]
     - ``l2_src_label``
   * - [111:104]
     - ``ip_dst_label``
   * - [103:96]
     - ``ip_src_label``
   * - [95:91]
     - ``port``
   * - [90:88]
     - ``kind``
   * - [87:85]
     - ``flags`` (malformed, truncated, beyond_window)
   * - [84]
     - ``non_first_fragment``
   * - [83:72]
     - ``vid``
   * - [71:69]
     - ``pcp``
   * - [68:53]
     - ``ethertype``
   * - [52:45]
     - ``ip_proto``
   * - [44:39]
     - ``dscp``
   * - [38:23]
     - ``l4_src``
   * - [22:7]
     - ``l4_dst``
   * - [6:1]
     - ``tcp_flags``
   * - [0]
     - ``l4_valid``

.. list-table:: ``acl_key_can_t`` (CAN kinds)
   :header-rows: 1

   * - bits
     - field
   * - [127:99]
     - ``id``
   * - [98]
     - ``ide``
   * - [97]
     - ``rtr``
   * - [96]
     - reserved, 0
   * - [95:91]
     - ``port``
   * - [90:88]
     - ``kind``
   * - [87:85]
     - ``flags``, 0
   * - [84]
     - reserved, 0
   * - [83:73]
     - ``dlc``
   * - [72:65]
     - ``sdt``
   * - [64:57]
     - ``vcid``
   * - [56:25]
     - ``af``
   * - [24:1]
     - data bytes 0 to 2 (byte 0 in [24:17])
   * - [0]
     - reserved, 0

``port``, ``kind`` and ``flags`` sit in the same bits in both layouts, so one
rule can select on them for every frame.

Lookup and resolution
---------------------

ACL scan
~~~~~~~~

Rule ``i`` of bank ``e`` holds a 128-bit value, a 128-bit mask and a valid
bit. It matches key ``k`` when it is valid and
``((k ^ value) & mask) == 0`` (a mask bit of 1 compares that key bit). The
rule index is ``row * lanes + lane``, and the lowest matching index wins. The
scan reads the bank of the lookup's epoch tag. If the first rule whose word
is uncorrectable comes before every matching rule, the scan reports the
safe case with that rule as its hit. If the winner's action word is
uncorrectable, the scan reports the safe case with the winner as its hit.
Uncorrectable rules after the winner are ignored.

Routes
~~~~~~

.. list-table::
   :header-rows: 1

   * - frame
     - table
     - key
   * - CAN kinds
     - CAN route (5)
     - ``{port, ide, id}`` (35 bits)
   * - IPv4 or IPv6 and ``dst_mac`` equal to the view's ``ROUTER_MAC``
     - trie (6)
     - IPv4 ``dst_ip[31:0]``, IPv6 ``dst_ip[127:64]``
   * - every other Ethernet frame
     - L2 FDB (4)
     - ``{vid, dst_mac}`` (60 bits)

A miss gives the epoch's default route and ``reason.default_route``. A trie
walk that meets a clear membership bit is a miss and also sets
``reason.lookup_fault``.

The trie walk uses the root of the lookup's view and family. A root with its
valid bit clear is a miss without fault. Otherwise, at each level (4 for
IPv4, 8 for IPv6) the walk takes the next address byte ``k``, from the most
significant, and:

#. reads node ``n``; a clear membership bit for the view is a fault;
#. reads entry ``base + popcount(bitmap[k:0]) - 1``, where bit 0 of the
   bitmap counts as set whatever is stored; a clear membership bit is a
   fault;
#. if the entry's result is valid, remembers its result index;
#. if the entry's child is valid and this is not the last level, continues
   at the child node, else stops.

If a result index was remembered, the walk reads that result. A clear
membership bit is a fault, otherwise the result is a hit. No remembered
result is a miss. An entry address at or beyond the entry pool ends the
walk as a fault. Child and result pointers always lie in their pools,
because a write that holds a pointer beyond its pool is refused. Every
pointer field of the image counts, whatever its valid bit: a node's entry
base, an entry's child and result, and a root's node. A node's
``base + popcount - 1`` is not checked, because the walk treats an entry
address at or beyond the pool as a fault.

Resolution
~~~~~~~~~~

Let ``G`` be the globals of the lookup's epoch tag.

#. If any word the lookup read was uncorrectable (the scan's safe case, a
   label, FDB or CAN route word, a trie word, or the policer configuration),
   the action is ``G.safe_action``, the route ``G.safe_route``,
   ``reason.safe`` is set, and ``no_match`` and ``default_route`` are 0.
   ``rule_hit`` and ``rule`` still give the scan's result, including its
   safe hit (see `ACL scan`_). When the uncorrectable word was a label, the
   key itself was unreliable, so a model must not check ``rule_hit`` and
   ``rule``.
#. Otherwise the action is the winner's (``rule_hit`` 1, ``rule`` its
   index), or ``G.default_action`` with ``reason.no_match``. The route is
   the route hit, or ``G.default_route`` with ``reason.default_route``.
#. ``permit`` is the action's. ``egress`` is the route's if ``permit``,
   else 0. ``tunnel`` is the action's if non-zero, else the route's.
   ``queue`` is the action's if non-zero, else the route's. ``remark_en``,
   ``remark_dscp``, ``mirror`` and ``log`` are the action's. ``epoch`` is the
   epoch tag. ``reason.parse`` is the request's flags. ``lookup_fault`` is
   set whenever the walk faulted.
#. The stream stages run on an Ethernet frame with a stream whose action
   permits (see `Per-stream filtering and gating`_). A stream drop sets
   ``permit`` and ``egress`` to 0.
#. If ``permit`` is 1, the action's ``police`` bit is set and the lookup is
   not a test lookup, policer ``policer`` checks the frame. An exceed sets
   ``permit`` and ``egress`` to 0 and sets ``reason.policer_exceed``.

``action_t`` (32 bits) is the format of every action word:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [31]
     - ``permit``
   * - [30]
     - ``log``
   * - [29]
     - ``mirror``
   * - [28]
     - ``police``
   * - [27:20]
     - ``policer``
   * - [19:17]
     - ``queue``
   * - [16]
     - ``remark_en``
   * - [15:10]
     - ``remark_dscp``
   * - [9:2]
     - ``tunnel``
   * - [1:0]
     - reserved, 0

``route_res_t`` (43 bits) is ``egress`` [42:11], ``tunnel`` [10:3] and
``queue`` [2:0].

Overrun descriptor
~~~~~~~~~~~~~~~~~~

An overrun descriptor is built from the safe action and safe route of the
epoch active in the cycle before the due cycle, merged as in step 3 above,
with ``epoch`` that epoch, ``rule_hit`` 0, ``rule`` 0, ``reason.overrun`` and
``reason.safe`` set and every other reason bit 0.

Registers
---------

The AXI4-Lite slave decodes a 16-bit byte address space of 32-bit registers.
The address must be a multiple of 4 and a write must have ``wstrb`` = 0xF.
The slave serves one read and one write at a time, independently. Register
writes take effect in the cycle after the write is accepted (``AW`` and
``W`` both taken). A read returns the register's value in the cycle its
address is accepted.

Responses:

* An access to an address not listed below gets SLVERR. Reads with SLVERR
  return 0.
* A write to a read-only register gets SLVERR. A read of a write-only
  register returns 0 with OKAY.
* A write that would touch the active view, or that arrives while the shadow
  is locked, gets SLVERR and changes nothing.
* Every other access gets OKAY.

Access types: RO read-only, RW read-write, WO write-only, W1C write 1 to
clear, WC a write of any value clears. Per-port and per-table rows are mapped
only for existing ports and tables (for example, ``OVERRUN[p]`` for
``p < NumPorts``).

64-bit values are accessed as two words, tear-free in the CLINT/ACLINT timer
pattern of the reference documents. Reading the low word of a hardware-driven
value (``TIME``, ``FLIP_TIME``) returns bits [31:0] of the accept cycle and
latches bits [63:32] of the same cycle. Reading the high word returns that
latched word. Writing the low word of a 64-bit register holds the value.
Writing the high word commits both halves in one cycle. A read returns the
committed value. The held low word resets to the low word's reset value.
``ROUTER_MAC`` and ``LOG_BASE`` follow the same write rule.

Identification and build
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x57474143
     - "WGAC"
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x0008
     - ``BUILD``
     - RO
     - build
     - [1:0] ``build_e``, [15:8] slots, [23:16] ACL lanes, [31:24] ACL rows
   * - 0x000C
     - ``PORTS``
     - RO
     - build
     - [7:0] 1G ports, [15:8] 2.5G ports, [23:16] CAN ports, [31:24] all
       ports
   * - 0x0010
     - ``HASH_SIZE``
     - RO
     - build
     - [15:0] buckets per way of the label tables and FDB, [31:16] of the CAN
       route table
   * - 0x0014
     - ``TRIE_SIZE``
     - RO
     - build
     - [15:0] trie nodes, [31:16] trie entries
   * - 0x0018
     - ``POOLS``
     - RO
     - build
     - [15:0] trie results, [31:16] policers and rule counters
   * - 0x001C
     - ``DELAY_ETH``
     - RO
     - build
     - [15:0] ``D`` of 1G ports, [31:16] ``D`` of 2.5G ports (0 without
       such ports)
   * - 0x0020
     - ``DELAY_CAN``
     - RO
     - build
     - [15:0] ``D`` of CAN ports
   * - 0x0024
     - ``CAL_POS``
     - RO
     - 0
     - [3:0] phase, [7:4] slot, [12:8] CAN port index served by this round,
       all of the cycle in which the read is accepted

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0040
     - ``CTRL``
     - RW
     - 0x1
     - [0] ``SCRUB_EN`` scrub the active view
   * - 0x0044
     - ``STATUS``
     - RO
     - 0x1
     - [0] ``INIT_DONE``, [1] ``EPOCH`` active epoch, [2] ``CMD_BUSY``,
       [3] ``TEST_BUSY``, [4] ``LOG_RUN``, [5] ``LOCKED`` shadow locked
   * - 0x0050
     - ``MAX_FRAME``
     - RW
     - 1522
     - [15:0] bytes reserved for a frame of unknown length
   * - 0x0054
     - ``HDR_TIMEOUT``
     - RW
     - 65536
     - open-header timeout in cycles, 0 off

``INIT_DONE`` reads 1 in every access that is served, because the slave
takes no access before the initialization ends. ``MAX_FRAME``,
``HDR_TIMEOUT`` and ``CTRL`` are not per epoch. They can be
written in any state and apply from the cycle after the write.

Each table scrubs its words in the background while ``SCRUB_EN`` is 1.
When the bit is 0, no new scrub step is started, and a step already started
completes. Host commands, walks, SYNC and lookups do not depend on the bit.

Epoch control
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0100
     - ``ACT_TIME_LO``
     - RW
     - 0
     - activation time [31:0], nanoseconds
   * - 0x0104
     - ``ACT_TIME_HI``
     - RW
     - 0
     - activation time [63:32]; commits
   * - 0x0108
     - ``EPOCH_CMD``
     - WO
     -
     - [1:0] 1 ARM, 2 DISARM, 3 SYNC, 0 no effect
   * - 0x010C
     - ``EPOCH_STATE``
     - RO
     - 0
     - [2:0] state (0 IDLE, 1 HELD, 2 WALK, 3 ARMED, 4 DRAIN, 5 SYNC),
       [4] active epoch
   * - 0x0110
     - ``EPOCH_RESULT``
     - RO
     - 0
     - [2:0] last outcome (0 none, 1 activated, 2 rejected, 3 disarmed,
       4 synced), [6:4] reject reason (0 none, 1 late, 2 checksum, 3
       uncorrectable word), [28:16] checksum mismatch mask
   * - 0x0114
     - ``FLIP_TIME_LO``
     - RO
     - 0
     - timebase at the last flip boundary [31:0]; latches the high word
   * - 0x0118
     - ``FLIP_TIME_HI``
     - RO
     - 0
     - latched [63:32]
   * - 0x0140 + 4k
     - ``EXP_CRC[k]``, k = 0-12
     - RW
     - 0
     - expected checksum ``k``
   * - 0x0180 + 4k
     - ``WALK_CRC[k]``, k = 0-12
     - RO
     - 0
     - checksum ``k`` computed by the last walk

Checksum ``k`` is that of table id ``k`` for ``k`` = 0-7 and 9-12, and
checksum 8 covers the globals. Rule counters have none. ``ACT_TIME`` and ``EXP_CRC``
follow the lock rule of the shadow (see `Locking`_).

Timebase
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0200
     - ``TIME_LO``
     - RO
     - 0
     - integer nanoseconds [31:0]; latches the high word
   * - 0x0204
     - ``TIME_HI``
     - RO
     - 0
     - latched [63:32]
   * - 0x0208
     - ``INCR_LO``
     - RW
     - 0x80000000
     - increment per cycle, fraction (2^-32 ns)
   * - 0x020C
     - ``INCR_HI``
     - RW
     - 0x00000002
     - increment per cycle, integer ns; commits
   * - 0x0210
     - ``ADJUST``
     - WO
     -
     - signed nanoseconds added once
   * - 0x0218
     - ``STEP_LO``
     - RW
     - 0
     - new time [31:0]
   * - 0x021C
     - ``STEP_HI``
     - RW
     - 0
     - new time [63:32]; commits and sets the timebase
   * - 0x0220
     - ``TIMER_CMP_LO``
     - RW
     - 0xFFFFFFFF
     - software timer compare [31:0]
   * - 0x0224
     - ``TIMER_CMP_HI``
     - RW
     - 0xFFFFFFFF
     - [63:32]; commits

The timebase is a 64.32 fixed-point count of nanoseconds. ``time(c)`` is its
integer part in cycle ``c``, and ``time(c + 1) = time(c) + INCR`` with the
fraction carried. It resets to 0 and counts from the end of reset, also
during initialization. The look-ahead ``time_next(c)`` equals
``time(c + 1)``. For a timebase write whose committing word is accepted in
cycle ``w``:

* ``INCR``: the new increment is added from ``time(w + 6) = time(w + 5) +
  INCR`` on.
* ``ADJUST``: ``time(w + 5)`` gets the value added once.
* ``STEP``: ``time(w + 5)`` is the written value with a zero fraction.

The timebase adds its 96-bit value in three registered slices for 400 MHz,
so a write reaches the count five cycles after it is accepted. A step and an
adjust committed in the same cycle cannot occur, because one AXI write is
accepted at a time.

``IRQ_TIMER`` is raised in every cycle ``c`` in which
``time(c) >= TIMER_CMP`` of cycle ``c - 1``, so a ``TIMER_CMP`` write reaches
the compare one cycle after it reads back.

Per-epoch globals
~~~~~~~~~~~~~~~~~

These registers read and write the shadow bank of ``globals_t``. The
router MAC is per epoch, so a new router MAC takes effect with the flip. They follow
the lock rule of the shadow.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0300
     - ``DEFAULT_ACTION``
     - RW
     - 0
     - ``action_t`` used when no rule matches
   * - 0x0304
     - ``DEFAULT_ROUTE_EGRESS``
     - RW
     - 0
     - egress mask of the default route
   * - 0x0308
     - ``DEFAULT_ROUTE_INFO``
     - RW
     - 0
     - [7:0] tunnel, [10:8] queue
   * - 0x030C
     - ``SAFE_ACTION``
     - RW
     - 0
     - ``action_t`` used on an uncorrectable read
   * - 0x0310
     - ``SAFE_ROUTE_EGRESS``
     - RW
     - 0
     - egress mask of the safe route
   * - 0x0314
     - ``SAFE_ROUTE_INFO``
     - RW
     - 0
     - [7:0] tunnel, [10:8] queue
   * - 0x0318
     - ``ROUTER_MAC_LO``
     - RW
     - 0
     - router MAC bits [31:0]
   * - 0x031C
     - ``ROUTER_MAC_HI``
     - RW
     - 0
     - [15:0] router MAC bits [47:32]; commits
   * - 0x0320
     - ``STREAM_METHOD``
     - RW
     - 0
     - [2p+1:2p] stream identification method of Ethernet port ``p``

Table commands
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0400
     - ``CMD_TABLE``
     - RW
     - 0
     - [3:0] table id
   * - 0x0404
     - ``CMD_OP``
     - RW
     - 0
     - [3:0] ``tbl_op_e``
   * - 0x0408
     - ``CMD_TARGET``
     - RW
     - 0
     - [3:0] RAM within the table
   * - 0x040C
     - ``CMD_VIEW``
     - RW
     - 0
     - [0] view read by ``TBL_READ`` and ``TBL_FIND``
   * - 0x0410
     - ``CMD_INDEX``
     - RW
     - 0
     - [15:0] index or slot
   * - 0x0414
     - ``CMD_COUNT``
     - RW
     - 0
     - [15:0] number of items of ``TBL_FILL``
   * - 0x0418
     - ``CMD_GO``
     - WO
     -
     - any value starts the command
   * - 0x041C
     - ``CMD_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``DONE``, [6:4] ``tbl_status_e`` of the last
       command
   * - 0x0440 + 4k
     - ``CMD_DATA[k]``, k = 0-9
     - RW
     - 0
     - command data bits [32k+31:32k]
   * - 0x0480 + 4k
     - ``CMD_RSP[k]``, k = 0-9
     - RO
     - 0
     - response data bits [32k+31:32k]

The write to ``CMD_GO`` sends the command to its table and is answered when
the table's response arrives. ``BUSY`` is set from the accept of that write
to the response. ``DONE`` is cleared by ``CMD_GO`` and set with the status
and response data. ``IRQ_CMD_DONE`` is raised when a table's response
arrives. The ``CMD_GO`` write gets SLVERR when the status is
``ST_PROTECT`` or ``ST_LOCKED``, and when the table id, or the op for that
table whatever the target, is not listed below (the status then reads
``ST_BAD_INDEX`` and nothing changes). A
command refused at the register file (op or table not listed, or locked)
reaches no table. It sets ``DONE`` and the status but raises no
``IRQ_CMD_DONE``. An insert of label 0 into a label table reaches no table
either, and the register file answers it as a table would, with
``ST_BAD_INDEX``, OKAY and ``IRQ_CMD_DONE``. Every other status is
answered with OKAY. ``TBL_SYNC`` is issued only by the epoch controller, so
a host ``TBL_SYNC`` is an op not listed.

Host test lookup
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0500 + 4k
     - ``TEST_REQ[k]``, k = 0-20
     - RW
     - 0
     - ``lookup_req_t`` bits [32k+31:32k] (bits above 668 are 0)
   * - 0x0580
     - ``TEST_VIEW``
     - RW
     - 0
     - [0] view searched
   * - 0x0584
     - ``TEST_GO``
     - WO
     -
     - any value starts a test lookup
   * - 0x0588
     - ``TEST_STATUS``
     - RO
     - 0
     - [0] ``BUSY``, [1] ``DONE``
   * - 0x0590 + 4k
     - ``TEST_RESULT[k]``, k = 0-2
     - RO
     - 0
     - ``desc_t`` bits [32k+31:32k] (bits above 75 are 0)

``TEST_GO`` copies the request and view, sets ``BUSY`` and clears ``DONE``.
The lookup is dispatched at the first boundary of a spare slot after the
cycle in which the ``TEST_GO`` write is performed (accepted, or released
from its hold), and runs the whole pipeline in the named view, whatever the
epoch register holds. Its
``epoch`` field is that view. It skips the policer check and changes no
policer, rule counter, stream counter, sticky flag, meter reservation, log
or traffic counter (``KEYQ_OVF``, ``OVERRUN``,
``LOST``). ECC events that its reads meet are counted like those of any
lookup, because they describe the memory, not the traffic. ``BUSY`` clears and ``DONE`` sets
when ``TEST_RESULT`` is written, and ``IRQ_CMD_DONE`` is raised. A
``TEST_GO`` written while ``BUSY`` is held until the running lookup ends.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0600
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [10:0] one bit per cause
   * - 0x0604
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [10:0]
   * - 0x0608
     - ``IRQ_PENDING``
     - RO
     - 0
     - [10:0] status and enable

``irq_o[i]`` is registered: it equals ``IRQ_STATUS[i]`` of its cycle and
``IRQ_ENABLE[i]`` of the cycle before. A status bit is set in every cycle in
which its condition holds. When the condition and a write of 1 meet in one
cycle, the bit stays set. A level cause's status bit follows its condition,
and a write of 1 to it has no effect.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - condition
   * - 0
     - ``IRQ_ACTIVATED``
     - drain after a flip ended
   * - 1
     - ``IRQ_ARM_REJECT``
     - an arm was rejected
   * - 2
     - ``IRQ_ECC_CORR``
     - an ``ECC_CORR`` event of any table
   * - 3
     - ``IRQ_ECC_UNCORR``
     - an ``ECC_UNCORR`` event of any table
   * - 4
     - ``IRQ_LOG_PEND``
     - ``LOG_HEAD != LOG_TAIL`` (level)
   * - 5
     - ``IRQ_LOG_OVF``
     - a log record was dropped
   * - 6
     - ``IRQ_LOG_BUSERR``
     - a log write got an error response
   * - 7
     - ``IRQ_DEC_FAULT``
     - an overrun or a lost header
   * - 8
     - ``IRQ_CMD_DONE``
     - a table answered a command, or SYNC or a test lookup completed
   * - 9
     - ``IRQ_TIMER``
     - ``time >= TIMER_CMP`` (level, see `Timebase`_)
   * - 10
     - ``IRQ_STREAM``
     - a stream filter or gate became blocked (see `Sticky flags`_)

Log ring
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0700
     - ``LOG_BASE_LO``
     - RW
     - 0
     - ring base [31:5]; [4:0] read 0
   * - 0x0704
     - ``LOG_BASE_HI``
     - RW
     - 0
     - ring base [63:32]; commits
   * - 0x0708
     - ``LOG_SIZE``
     - RW
     - 0
     - [16:0] ring size in records, 2 to 65536
   * - 0x070C
     - ``LOG_HEAD``
     - RO
     - 0
     - [15:0] next record the hardware writes
   * - 0x0710
     - ``LOG_TAIL``
     - RW
     - 0
     - [15:0] next record software reads
   * - 0x0714
     - ``LOG_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x0718
     - ``LOG_STATUS``
     - RO
     - 0
     - [0] ``RUN``, [1] ``BUSERR``, [7:4] writes outstanding (0-4),
       [12:8] FIFO level (0-16)
   * - 0x071C
     - ``LOG_OVF``
     - WC
     - 0
     - records dropped, saturating

``RUN`` reads 1 while ``ENABLE`` is 1 or a write is outstanding, and
``STATUS.LOG_RUN`` is the same bit. A write to ``LOG_BASE`` or ``LOG_SIZE``
while ``RUN`` is 1, a size outside 2 to 65536 or a ``LOG_TAIL`` at or above
the size gets SLVERR. Writing ``LOG_SIZE`` sets head and tail to 0.
``LOG_HEAD`` moves only as described in `Log`_. A write of ``LOG_CTRL``
with ``ENABLE`` = 1 clears ``BUSERR``. ``LOG_OVF`` counts the dropped
records and saturates at 0xFFFFFFFF. The status fields and ``LOG_HEAD`` are
those of the cycle in which the read is accepted.

Event counters
~~~~~~~~~~~~~~

Every event counter is 32 bits, saturates at 0xFFFFFFFF, resets to 0 and is
cleared by a write of any value (WC). ``FE_FCS`` counts the frame ends of
all Ethernet ports, so it adds the number of them in each cycle.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - counts
   * - 0x1000 + 4p
     - ``KEYQ_OVF[p]``, p < ``NumPorts``
     - requests dropped at a full key queue
   * - 0x1080 + 4p
     - ``OVERRUN[p]``, p < ``NumPorts``
     - overrun descriptors
   * - 0x1100 + 4p
     - ``LOST[p]``, p < ``NumPorts``
     - headers lost at a full release queue
   * - 0x1180 + 4p
     - ``FE_ORPHAN[p]``, p < ``NumEth``
     - frame ends without an open header
   * - 0x1200 + 4p
     - ``FE_MISSING[p]``, p < ``NumEth``
     - open headers closed without a frame end
   * - 0x1280 + 4t
     - ``ECC_CORR[t]``, t = 0-12
     - corrected single-bit errors of table ``t``
   * - 0x12C0 + 4t
     - ``ECC_UNCORR[t]``, t = 0-12
     - uncorrectable words of table ``t``
   * - 0x1300
     - ``FE_FCS``
     - frame ends with a failed FCS that closed an open header, all ports

Each table counts its ECC events as follows.

* ACL: scrub alone counts, once per word and pass. A corrected word is
  written back. Lookups and commands count nothing.
* Hashed tables: every read of a bucket pair (lookup, command, walk or
  scrub) also reads the four stash entries, and it counts one event of each
  kind that any of its eight words or four stash entries showed. Every
  uncorrectable word that scrub, a walk or a command reads is also reported
  to the log with its slot index (target 0), one a cycle. Scrub, the
  checksum walk and SYNC report stash entries with the last bucket of their
  pass only, the kick engine reports the bucket words of its reads, and
  lookups report nothing. A poison mark is not an ECC event.
* Trie: ``ECC_CORR`` counts the words that scrub writes back corrected.
  ``ECC_UNCORR`` counts the uncorrectable words read by scrub and by
  lookups. A word marked by a repair has a good code and is not counted.
* Rule counters: every read of a counter word by an update, a command or
  scrub counts, except a read whose word is replaced by a newer write
  already in flight. A corrected word is written back.
* Stream identity table: as the other hashed tables.
* Stream filters, gates and meters: a configuration or list word counts
  when scrub reads it, once per word and pass. A filter counter word counts
  as a rule counter word does, and a meter state word as a policer state
  word does.
* Policers: a configuration word counts when scrub reads it, once per word
  and pass. A state word counts each time a check, charge, close, sweep step
  or host read takes it from the RAM. A repair counts nothing. A state word
  is rewritten corrected by every operation but a host read.

Every table also reports to the log each uncorrectable word that scrub, a
walk or a command reads, with its target and index as in the command images.
Lookups report nothing. A word is reported once for every such read, so
scrub reports it once per pass until it is repaired.

* ACL: the words read by scrub, the walk, ``TBL_READ`` and SYNC. Writes and
  fills read nothing.
* Trie: the words read by scrub, the walk and every command, the range
  check of a write or fill included. A word that the walk reads as marked
  for the shadow view is reported like an uncorrectable one.

Tables
------

.. list-table::
   :header-rows: 1

   * - id
     - table
     - kind
     - targets
   * - 0
     - ACL
     - banked
     - 0 rule rows, 1 actions
   * - 1
     - MAC+VLAN labels
     - hashed, 60-bit key, 8-bit label
     - 0
   * - 2
     - IPv4 labels
     - hashed, 32-bit key, 8-bit label
     - 0
   * - 3
     - IPv6 labels
     - hashed, 128-bit key, 8-bit label
     - 0
   * - 4
     - L2 FDB
     - hashed, 60-bit key, ``route_res_t``
     - 0
   * - 5
     - CAN route
     - hashed, 35-bit key, ``route_res_t``
     - 0
   * - 6
     - trie
     - versioned, roots banked
     - 0 nodes, 1 entries, 2 results, 3 roots
   * - 7
     - policers
     - configuration banked, state shared
     - 0 configuration, 1 state
   * - 8
     - rule counters
     - shared
     - 0
   * - 9
     - stream identity
     - hashed, 67-bit key, 8-bit filter index
     - 0
   * - 10
     - stream filters
     - configuration banked, counters shared
     - 0 configuration, 1 and 2 counters
   * - 11
     - stream gates
     - banked
     - 0 configuration, 1 list entries
   * - 12
     - flow meters
     - configuration banked, state shared
     - 0 configuration, 1 state

Banked state has one copy per view (ACL rows and actions, policer
configuration, trie roots, globals). Versioned state has one copy with one
membership bit per view (hashed entries, trie nodes, entries and results).
An item is in view ``e`` when its bit ``e`` is set.

Command data images
~~~~~~~~~~~~~~~~~~~

Bits of the 320-bit command data (``CMD_DATA``) and response
(``CMD_RSP``). Unlisted bits are 0 in a response and ignored in a command.
``v0`` and ``v1`` are the membership bits of views 0 and 1. In a write, only
the shadow view's bit is taken and the active bit is kept by hardware.

.. list-table::
   :header-rows: 1

   * - table, target
     - image
     - content bytes
   * - ACL, 0
     - [127:0] value, [255:128] mask, [256] valid
     - 33
   * - ACL, 1
     - [31:0] ``action_t``
     - 4
   * - hashed (1-5)
     - [127:0] key, [191:128] result, [192] ``v0``, [193] ``v1``, [194]
       and [195] poison bits of view 0 and 1 (read only)
     - key, result
   * - trie, 0 node
     - [255:0] bitmap, [271:256] entry base, [272] ``v0``, [273] ``v1``
     - 34
   * - trie, 1 entry
     - [0] child valid, [16:1] child node, [17] result valid,
       [33:18] result index, [34] ``v0``, [35] ``v1``
     - 5
   * - trie, 2 result
     - [42:0] ``route_res_t``, [63] ``v0``, [64] ``v1``
     - 6
   * - trie, 3 root
     - [15:0] node, [16] valid; index 0 IPv4, 1 IPv6
     - 3
   * - policers, 0 configuration
     - [31:0] rate in bytes per ns (2^-32 units), [63:32] burst in bytes
     - 8
   * - policers, 1 state
     - [63:0] tokens (signed, 2^-32 bytes), [95:64] reserved bytes,
       [159:96] last update (ns)
     -
   * - rule counters, 0
     - [63:0] packets, [127:64] bytes, [128] invalid
     -
   * - stream filters, 0 configuration
     - [37:0] ``filter_cfg_t``
     - 5
   * - stream filters, 1 counters
     - [63:0] matching, [127:64] passing, [191:128] not passing, [192]
       invalid
     -
   * - stream filters, 2 counters
     - [63:0] passing SDU, [127:64] not passing SDU, [191:128] red, [192]
       invalid
     -
   * - stream gates, 0 configuration
     - [72:0] ``gate_cfg_t``
     - 10
   * - stream gates, 1 list entry
     - [36:0] ``gate_entry_t``
     - 5
   * - flow meters, 0 configuration
     - [132:0] ``meter_cfg_t``
     - 17
   * - flow meters, 1 state
     - [255:0] ``meter_state_t``
     -

Hashed keys are ``{vid, mac}`` (vid in [59:48]) for tables 1 and 4, the
address for tables 2 and 3, ``{port, ide, id}`` (port in [34:30]) for
table 5 and ``{port, method, vid, mac}`` (port in [66:62]) for table 9.
Their key is 8, 4, 16, 8, 5 and 9 bytes long and their result 1, 1, 1, 6, 6
and 1 bytes (a label table's result is [135:128]). Key and result bits
above a table's widths are ignored in a command and read as 0.

Commands
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - op
     - tables
     - action
   * - ``TBL_NOP``
     - all
     - nothing
   * - ``TBL_READ``
     - all
     - returns the item at ``INDEX``; for banked state the copy of
       ``CMD_VIEW``; for versioned state the stored item with both bits
   * - ``TBL_WRITE``
     - 0, 6, 7 (target 0), 8, 10, 11, 12 (target 0)
     - writes the item at ``INDEX`` (shadow bank or shadow membership); on
       table 10 targets 1 and 2 it clears all six counters of the filter
   * - ``TBL_FILL``
     - 0, 6, 7 (target 0), 8, 10, 11, 12 (target 0)
     - writes the same image to ``COUNT`` items from ``INDEX``
   * - ``TBL_INSERT``
     - 1-5, 9
     - inserts the key and result into the shadow view
   * - ``TBL_DELETE``
     - 1-5, 9
     - removes the key from the shadow view
   * - ``TBL_FIND``
     - 1-5, 9
     - searches the key in ``CMD_VIEW``; returns its key and result with
       both membership bits 0, or ``ST_NOT_FOUND``
   * - ``TBL_REPAIR``
     - 0-12
     - rewrites an uncorrectable word (below)

Every table answers ``TBL_NOP`` with ``ST_OK`` and a target that it does
not have with ``ST_BAD_INDEX``. A hashed table ignores ``CMD_TARGET``. The
shadow view of a command is the one of the cycle in which the table accepts
it.

Status:

* ``ST_BAD_INDEX``: an index, or a fill range, outside the target, a trie
  pointer beyond its pool in the write data, or a label of 0 given to an
  insert. Nothing changes. A ``TBL_FILL`` with ``COUNT`` 0 writes nothing,
  and its status, ``ST_OK`` or ``ST_BAD_INDEX``, is free.
* ``ST_PROTECT``: the command would change the content of an item in the
  active view, write an active root, or write or fill policer or meter
  state. Only the
  item's shadow bit may change. A fill checks its whole range first and
  writes nothing if any item is protected.
* ``ST_LOCKED``: a command that changes shadow state while the shadow is
  locked.
* ``ST_FULL``: an insert found no free slot within 8 kicks. Nothing moves.
* ``ST_NOT_FOUND``: a delete or find without the key in the view.
* ``ST_UE``: the command read an uncorrectable word it needed (on a hashed
  table also a word poisoned for the view it works on). Nothing changes. A ``TBL_READ`` of an uncorrectable word, and a trie
  ``TBL_WRITE`` or ``TBL_FILL`` whose range holds one, answer ``ST_UE``.
  ``TBL_INSERT``, ``TBL_DELETE`` and ``TBL_FIND`` answer ``ST_UE`` when the
  key is not in a good word of the view and a word they read was
  uncorrectable.

Hashed tables hold two ways of 4-entry buckets and a 4-entry stash. Each
bucket entry and each stash entry is one SECDED word. A single-bit error is
corrected on every read and written back by scrub, which writes back the
stash with every bucket pair. A stash entry with a double-bit error is an
uncorrectable word like a bucket word, and every lookup and every command
reads the whole stash. Slot
``s`` is way 0 for ``s < 4B``, way 1 for ``4B <= s < 8B`` and the stash for
``8B <= s < 8B + 4``, with ``B`` buckets per way and four slots a bucket.
The bucket of a key in way ``w`` is an H3 hash: index bit ``r`` is the
parity of the key ANDed with row ``HashRows[w][r]`` of ``wg_hash_pkg``
(a constant table made by ``dv/scripts/gen_hash_matrix.py``). A view holds
at most one entry per key. A slot is free when both of its bits are clear.
A read of a free slot returns both bits 0, and its key and result are
undefined. ``TBL_INSERT`` into the shadow view ``s`` (active view ``a``):

.. list-table::
   :header-rows: 1

   * - entries with the key
     - outcome
   * - in ``s`` with the same result
     - nothing changes
   * - in ``s`` and ``a`` with another result
     - its ``s`` bit is cleared and a new entry in ``s`` only is made
   * - in ``s`` only, another result; one in ``a`` only holds the new
       result
     - the ``s``-only entry is freed and the ``a``-only entry gets its
       ``s`` bit
   * - in ``s`` only, another result, otherwise
     - its result is rewritten
   * - none in ``s``; one in ``a`` only with the same result
     - its ``s`` bit is set
   * - none in ``s`` otherwise
     - a new entry in ``s`` only is made

A new entry goes into the lowest free slot of the bucket with more free
slots (way 0 on a tie), or else into a free slot of the stash. Failing that, the engine searches, reading only,
for a kick path that ends in a free slot. The path starts in one home
bucket, takes a victim in each bucket that has no free slot, and continues
in the victim's other bucket. It never uses a slot already on its own path
and holds at most 8 kicks. When the walk from one home bucket fails, it is
tried once from the other. A search that meets an uncorrectable word in a
bucket without a free slot ends with ``ST_UE``, because that word could
belong to the path. A found path is executed from its free end backward.
Each move writes the entry into its new place and frees the old place in a
later cycle. A lookup that reads the RAMs between the two writes finds two
identical copies of the entry and returns it once, as a hit without
``ue``. A lookup before or after the move finds it once. A moved entry
keeps both bits, and every entry stays in a slot that its own lookups
read. Once a home slot is free, the
insert is decided again as above. A move that finds a word gone
uncorrectable since the search stops with ``ST_UE``. The moves already
made stay, each of them whole, and the key is not inserted.

A hashed table runs one job at a time: a host command, a SYNC walk, a
checksum walk step or a scrub step. Nothing else writes the table between an
insert's search and its last move, so the path that was found is still the
path that is executed. A scrub reads a bucket and writes it back with no
other write in between, because a write-back after a move or an insert
would restore the old word and lose an entry.

``TBL_DELETE`` clears the shadow bit, which frees the slot when the active
bit is clear too.

A trie write may change only an item's shadow bit when the item is in the
active view. A root read returns the root of ``CMD_VIEW``, and a root write
goes to the shadow view's root of that family. ``TBL_FILL`` does not apply
to roots. A node whose shadow bit is clear may point to anything, because
lookups check membership.

An ACL write or fill whose epoch changes between its acceptance and the
write of a word answers ``ST_PROTECT``, and no word is written from then
on. After every change of the epoch register the ACL starts no command and
no scrub access for ``AclLat`` = 28 cycles, because lookups of the old
epoch still read the bank that has just become the shadow.

Policer and meter state can only be read and repaired. Rule counters and
filter counters (table 10, targets 1 and 2) can be read, written and filled
in every state, and a write clears ``invalid``. A filter counter write or
fill clears all six counters of each filter it names, whatever the image.
A meter state repair sets empty buckets (all four values 0, last update
now) whatever the image. The stream identity table is a hashed table in
every rule of this note, and tables 10-12 are banked like the policer
configuration.

``TBL_REPAIR`` takes the same image as a write. For banked state and
counters it is a write. For versioned state, a repair of an uncorrectable
word writes the given content and shadow bit even when the item is in the
active view, and marks the word poisoned for the active view. Lookups of
that view still read it as uncorrectable, so they keep the safe action until
an activation replaces the view. The mark is cleared by the next write of
the word in a later shadow view and by SYNC. For policer state, a repair sets an empty bucket (tokens
0, reserved 0, last update now) whatever the image. A repair never changes
what the active view decides.

The ACL's banks are separate words, so its shadow bank already is the
shadow content. An ACL repair is a write into the bank that ``CMD_VIEW``
names, and that must be the shadow bank:

* ``CMD_VIEW`` names the shadow bank: the word is written as by
  ``TBL_WRITE``, good or uncorrectable, and the answer is ``ST_OK``.
* ``CMD_VIEW`` names the active bank: ``ST_PROTECT``, nothing is written.

An uncorrectable word of the active bank stays as it is, and it is its own
mark. Scans of the active view keep the safe case until a flip makes the
repaired shadow bank active. The old bank's word is then replaced by a
write, a fill or SYNC, and until then a walk of that bank rejects the arm.

A trie repair of a node, entry or result reads the word first:

.. list-table::
   :header-rows: 1

   * - word read
     - outcome
   * - uncorrectable, or marked for the active view
     - the content and the shadow bit of the image are written, the active
       bit is stored as 0 and the word is marked for the active view;
       ``ST_OK``
   * - good and not marked for the active view
     - as ``TBL_WRITE``: ``ST_OK``, or ``ST_PROTECT`` with nothing written
       when the item is in the active view and the content differs

A repair of a good word without a mark never sets one, so the host cannot
use it to turn an active route into a safe one. A repair is checked like a
write first (index, pointers and the lock), and a trie root repair is a root
write.

A trie word marked for view ``v`` reads as uncorrectable to every lookup,
walk and SYNC of view ``v``, although its code is good. Lookups tagged ``v``
give ``ue`` without counting in ``ECC_UNCORR``, a walk of ``v`` as the
shadow rejects the arm with reason uncorrectable word, and a SYNC while
``v`` is active skips the word. ``TBL_READ`` answers ``ST_OK`` with the
stored content and bits, and the mark is not part of the image. A write or
fill of a word marked for the active view keeps the mark, and it may change
the content because the stored active bit is 0. The mark of view ``v`` ends
when bit ``v`` is next written, by a write, fill, repair or SYNC, which can
only happen once ``v`` is the shadow. A repair made while view ``a`` is
active therefore reaches lookups only through the checked activation: the
walk reads the repaired content in the shadow view, the flip makes it
active, and view ``a`` keeps its mark until the word is rewritten or synced.
Reset clears every mark.

On a hashed table ``INDEX`` is the slot index of ``TBL_READ`` and the image
is that of an insert, with the shadow view's bit ([192] or [193]) as the new
shadow bit. Each word holds one poison bit per view, read back by
``TBL_READ`` in [194] (view 0) and [195] (view 1). A lookup, a find or a
checksum walk of a view whose poison bit is set reads the word as
uncorrectable, and a poison bit alone counts no ECC event. The repair reads
the slot's bucket, the key's bucket in the other way and the stash, and
answers as follows (``s`` shadow view, ``a`` active view).

.. list-table::
   :header-rows: 1

   * - slot
     - answer and action
   * - correctable and neither poison bit set
     - ``ST_PROTECT``, nothing changes
   * - shadow bit 1 in the image and the slot in way ``w`` is not the key's
       bucket in ``w``, or another good word of the read holds the key in
       ``s``
     - ``ST_BAD_INDEX``, nothing changes
   * - shadow bit 1 in the image and another word of the read uncorrectable
       or poisoned for ``s``
     - ``ST_UE``, nothing changes
   * - uncorrectable
     - ``ST_OK``; key, result and ``s`` bit from the image, ``a`` bit 0,
       poisoned for ``a`` and not for ``s``
   * - correctable with a poison bit set
     - ``ST_OK``; key, result and ``s`` bit from the image, ``a`` bit and
       the poison bit of ``a`` kept, the poison bit of ``s`` cleared

Every write of a word by a command clears its poison bit of the shadow view.
SYNC skips a word poisoned for the active view, as it skips an uncorrectable
word, and gives a word poisoned for the shadow view the active bit and
clears that mark. Inserts, deletes and SYNC never clear a poison bit of the
active view, and moves never take a poisoned word, so the active view's
decisions change only through an activation. A repaired word in the shadow
view is covered by the checksum walk like any other entry, so the
activation that hands it to the active view is checked.

Epoch sequence
--------------

The epoch register names the active view. The other view is the shadow.

#. IDLE. Shadow writes and commands are accepted.
#. ``EPOCH_CMD`` = ARM (only in IDLE) enters HELD and locks the shadow from
   that cycle on, not from the start of the walk. HELD lasts until no host
   table command is in flight, so a command taken before the arm has made
   all its writes before the walk starts. It does not wait for scrub, which
   runs in every table while ``CTRL.SCRUB_EN`` is 1.
#. WALK. Every table computes the checksum of its shadow view in its free
   cycles. When all are done, all thirteen checksums are compared with
   ``EXP_CRC``. A match enters ARMED. A mismatch, or an uncorrectable word
   read by the walk, rejects the arm. A walk reads one word in each free
   maintenance cycle of its table. The trie is the longest, with about
   10,800 words in the small build and 43,000 in the large one, and lookups
   take some of its cycles. With minimum-size frames on every port, scrub on
   and host writes running, the longest walk we measured from the accept of
   ARM to the first read of ARMED was 10,938 cycles (27.3 us) in the small
   build and 45,018 cycles (112.5 us) in the large one (``make test``, tests
   ``top_all_ports_act_small`` and ``top_all_ports_act``, three seeds and
   three arms each). The host must place ``ACT_TIME`` at least 60 us (small)
   or 250 us (large) after the arm, about twice the measured walk, so a
   heavier lookup load or a slow poll of ``EPOCH_STATE`` still leaves the arm
   in time. The lead does not cover a long host command that the arm waits
   for in HELD, so such a command should be finished before the arm. Every
   walk starts from
   the beginning of each table. A walk abandoned by a disarm or a late
   reject is stopped, and its completion is dropped, even when a new arm
   has already started the next walk. Only a walk that runs whole within
   one WALK state can enter ARMED.
#. ARMED. In every cycle ``c`` at phase 15 (the cycle before boundary
   ``b = c + 1``) the controller compares ``time_next(c)`` with
   ``ACT_TIME``. If ``time_next(c) >= ACT_TIME``, the epoch register
   toggles, so the lookup dispatched at ``b`` and every later one carry the
   new epoch. The flip therefore lands at the first boundary ``b`` with
   ``time(b) >= ACT_TIME``. ``FLIP_TIME`` records ``time(b)``.
#. DRAIN lasts ``LookupLat + 1`` = 53 cycles (``b`` to ``b + 52``). Then
   the state returns to IDLE with outcome activated, and the condition of
   ``IRQ_ACTIVATED`` holds in ``b + 53``, the first IDLE cycle. The final
   old-epoch lookup is dispatched at ``b - 16`` and
   makes its last table read before ``b + 36``, so DRAIN must last at least
   ``LookupLat - 16`` = 36 cycles. Until DRAIN ends, the view that the flip
   has just made the shadow still serves lookups.

Rejects and commands:

* Late arm. In every cycle ``c`` in HELD or WALK with
  ``time_next(c) >= ACT_TIME`` the arm is rejected at once (reason late).
  An arm written when the time has already passed is rejected this way.
* A reject returns to IDLE with the old epoch, sets the outcome, reason and
  mismatch mask, and raises ``IRQ_ARM_REJECT``.
* DISARM in HELD, WALK or ARMED returns to IDLE with outcome disarmed and no
  interrupt. In other states it has no effect.
* SYNC (only in IDLE) copies the active view into the shadow view of every
  table: the active bank into the shadow bank of every banked RAM (globals
  included) and the active bit into the shadow bit of every versioned item.
  Words that are uncorrectable are skipped. The shadow is locked while it
  runs. At the end the outcome is synced and ``IRQ_CMD_DONE`` is raised. A
  hashed table runs SYNC as two walks. The first frees the entries that are
  in the shadow view only, and the second adds the shadow bit to every
  active entry, so a shadow view never holds one key twice. A shadow-view
  lookup during SYNC may see a key's old entry, a miss or its new entry.
* ARM or SYNC outside IDLE gets SLVERR and changes nothing.

A timebase step forward past ``ACT_TIME`` flips at the next boundary. A step
backward delays the flip until the time is reached again. Without backward
steps the flip lands never before ``ACT_TIME`` and at most 16 cycles after the
first cycle with ``time >= ACT_TIME``.

Locking
~~~~~~~

Shadow state is every table command that changes the shadow
(``TBL_WRITE``, ``TBL_FILL``, ``TBL_INSERT``, ``TBL_DELETE``,
``TBL_REPAIR`` on tables 0-7 and 9-12, except the filter counters and the
meter state), the globals, ``ACT_TIME`` and ``EXP_CRC``.

.. list-table::
   :header-rows: 1

   * - state
     - a write to shadow state
   * - IDLE
     - performed
   * - HELD, WALK, ARMED, SYNC
     - locked: SLVERR (``ST_LOCKED`` for a command), nothing changes
   * - DRAIN
     - held until DRAIN ends, then performed

A write held in DRAIN is performed in the first IDLE cycle (``b + 53``) and
answered after it. Its shadow view is taken when it is performed, not when
it is accepted, so it writes the view that the flip has just made the
shadow. A write is never performed in WALK or ARMED, so no insert moves an
entry while a walk runs or after it has checked the shadow.

Reads, ``TBL_READ``, ``TBL_FIND``, test lookups and rule-counter commands
are served in every state. A ``CMD_GO`` written during SYNC and not refused
is held until SYNC ends, and the host writes behind it wait.

Checksums
---------

Checksums are CRC-32 with the zlib conventions (``zlib.crc32`` of the byte
sequence). The walk covers the shadow view only. An item's content bytes are
the first bytes of its command data image (table above) in little-endian
order, without the membership bits.

.. list-table::
   :header-rows: 1

   * - k
     - covers
     - byte sequence
   * - 0
     - ACL shadow bank
     - for every rule in index order, its 33 row bytes; then for every rule
       in index order, its 4 action bytes
   * - 1-5
     - hashed tables
     - sum modulo 2^32, over the entries in the shadow view, of the CRC-32
       of the entry's key bytes followed by its result bytes; 0 for an
       empty view
   * - 6
     - trie
     - for every node in index order, a membership byte and 34 content
       bytes; then every entry (membership byte, 5 bytes); then every
       result (membership byte, 6 bytes); then the shadow view's IPv4 and
       IPv6 roots (3 bytes each)
   * - 7
     - policer configuration, shadow bank
     - for every policer in index order, 8 bytes
   * - 8
     - globals, shadow bank
     - router MAC (6 bytes), ``DEFAULT_ACTION`` (4 bytes), default route (6 bytes of the packed
       ``route_res_t``), ``SAFE_ACTION`` (4), safe route (6),
       ``STREAM_METHOD`` (4)
   * - 9
     - stream identity
     - as tables 1-5, over 9 key bytes and 1 result byte
   * - 10
     - stream filter configuration, shadow bank
     - for every filter in index order, 5 bytes
   * - 11
     - stream gates, shadow bank
     - for every gate in index order, 10 configuration bytes; then for every
       list entry in index order, 5 bytes
   * - 12
     - flow meter configuration, shadow bank
     - for every meter in index order, 17 bytes

The membership byte is 1 when the item's shadow bit is set and 0 otherwise.
Membership bits inside the content bytes (trie entries) read as zero. An
item outside the shadow view keeps its full length, a membership byte of 0
followed by all-zero content bytes, so the checksum depends only on the view.
Each hashed table is summed over its own entries, so the checksum does not
depend on placement. Every field is little-endian, the router MAC included,
and the two roots follow the results (IPv4 first).

When all walks are done the thirteen checksums are compared with
``EXP_CRC``.
The mismatch mask holds the result of that compare for a checksum or an
uncorrectable-word reject (an uncorrectable word may also set its table's
bit) and is 0 for every other outcome. An uncorrectable word read by a walk
rejects the arm with reason uncorrectable word, which wins over checksum,
and late wins over both. The walk's reads of a hashed table count in its
``ECC_CORR`` and ``ECC_UNCORR`` counters like any other read.

Policers
--------

Each policer has a configuration per view (rate ``R`` in 2^-32 bytes per ns
and burst ``B`` in bytes) and one shared state (tokens ``T`` in 2^-32
bytes, signed; reserved bytes ``V``; last update ``U``).

* Refill at time ``t`` (integer ns): ``e = t - U`` if ``t >= U``, else 0,
  capped at 2^24. ``T = min(T + R * e, B * 2^32)`` and ``U = t``. The active
  view's rate and burst are used, except that a check uses the view of the
  lookup's tag. A background sweep refills every policer at least every
  2^20 ns, so the cap never binds under rated use.
* Check of an Ethernet frame: refill, then admit if ``T > V * 2^32``. An
  admitted frame adds its ``length_hint``, or ``MAX_FRAME`` when the hint is
  0, to ``V``. A frame that is not admitted changes nothing more.
* Check of a CAN frame: refill, then admit as above, and an admitted frame
  subtracts its payload bytes from ``T`` at once. Payload bytes are 0 for
  ``rtr``, ``dlc + 1`` for XL, ``min(dlc, 8)`` for CC, and for FD ``dlc``
  up to 8, then the table (9: 12, 10: 16, 11: 20, 12: 24, 13: 32, 14: 48,
  15: 64), and 64 above 15.
* Charge at the frame end of an admitted Ethernet frame: refill, subtract
  the frame-end byte count from ``T`` (which may go negative), and subtract
  the frame's reservation from ``V``. A frame closed without a frame end,
  or by a frame end with a failed FCS, only subtracts its reservation. ``V`` saturates at 0 on every release.
* An uncorrectable state word is repaired to an empty bucket before use, so
  that check exceeds. An uncorrectable configuration word read by a check
  makes the decision safe, and that check changes no state.
* A charge, close or sweep step whose configuration word is uncorrectable
  skips the refill and the burst limit, sets ``U = t`` and applies the rest
  of its update.
* A policer index at or above the build's count is never checked (below),
  and a charge of such an index is ignored.
* A burst of 2^31 bytes or more acts as 2^31 - 1 bytes, so that ``T``
  always fits its 64 signed bits.

A decision with ``reason.safe`` is never policed, whatever the police bit
of ``SAFE_ACTION``. An action that names a policer at or beyond the build's
number of policers (``POOLS[31:16]``) is not policed either. The
reservation of a frame without a length hint is the ``MAX_FRAME`` value of
cycle ``t0 + 36``. The check of a lookup dispatched in cycle ``t0`` refills
with ``time(t0 + 36)``. A charge or close is applied with the time of a
cycle no earlier than the frame end (or the close) and no earlier than the
cycle in which the frame's decision is written (``t0 + 52``), and less than
256 cycles after the later of the two. A check and a charge of one policer
less than 256 cycles apart may be applied in either order, and refills by
the sweep may fall anywhere in between. Each policer admits
within 0.1% of rate times time plus burst, or within one maximum frame,
whichever is larger.

Rule counters
-------------

Rule counter ``i`` holds 64-bit packet and byte counts for rule index ``i``.
An Ethernet frame whose descriptor has ``rule_hit`` adds one packet and its
frame-end byte count at its frame end (applied under the timing rule of a
charge, see `Policers`_). A CAN frame with ``rule_hit`` adds one packet and
its payload bytes when its decision is written, ``t0 + 52``, which is before
its descriptor leaves. A decision written in its due cycle or later is an
overrun. Test lookups, overruns, lost
headers, frames closed without a frame end and frames whose frame end
failed its FCS count nothing. A rule index
at or beyond the number of counters (``POOLS[31:16]``, below the rule count
only in the formal build) counts nothing. An
uncorrectable counter word is zeroed, flagged ``invalid`` and then updated.
A ``TBL_READ`` that meets one answers ``ST_UE`` with the zeroed word and
``invalid`` set, and leaves the word that way. The word is reported to the
log when a command or scrub finds it, not when an update does.
Host access to a counter and an update of it are serialized in either order.
The counts wrap modulo 2^64.

Log
---

Deny-with-log decisions (``permit`` 0 and ``log`` 1), policer exceeds, safe
decisions, overruns, lost headers and uncorrectable words found outside
lookups each make one 32-byte record. A traffic decision makes at most one
record, with the first of safe, stream, policer exceed and deny as its
cause. An
overrun makes an overrun record only, although its descriptor is safe as
well. A lookup whose result comes too late and is discarded (see `Key
queues and the calendar`_) makes no record of its own, because its frame's
descriptor is the overrun. Test lookups make no record. An event makes a
record only when ``LOG_CTRL.ENABLE`` is 1 in the event's cycle.

.. list-table:: Log record
   :header-rows: 1

   * - bytes
     - field
   * - 0-7
     - ``TIME`` in the event's cycle (table below)
   * - 8-23
     - the ACL key of a decision; for an uncorrectable word, byte 8 table
       id, byte 9 target, bytes 10-11 index and the rest 0; 0 for an overrun
       and a lost header
   * - 24
     - port; 0 for an uncorrectable word
   * - 25
     - the decision's rule index; 0 for the other causes
   * - 26
     - cause: 1 deny, 2 policer exceed, 3 safe, 4 overrun, 5 lost, 6
       uncorrectable word, 7 stream (see `Stream log records`_)
   * - 27
     - [0] epoch, [1] permit, [2] rule_hit, [3] safe, [4] policer_exceed,
       [5] no_match, all of the descriptor; 0 for a lost header and an
       uncorrectable word
   * - 28-31
     - the action word applied: the decision's action (the safe action for a
       safe decision), the overrun descriptor's safe action for an overrun
       (so of the epoch active in the cycle before the due cycle), 0 for the
       other causes

.. list-table:: Event cycle
   :header-rows: 1

   * - cause
     - event cycle
   * - deny, policer exceed, safe, stream
     - t0 + 52 of the lookup
   * - overrun
     - the due cycle, in which the overrun descriptor leaves
   * - lost
     - the header's completion cycle
   * - uncorrectable word
     - the cycle in which the table reports the word

Records are made by one builder and queued in a FIFO of 16. Each source holds
at most one pending event: the decision, the overrun of every port, the lost
header of every port and the uncorrectable word of every table. An event of
cycle ``c`` is pending from ``c + 1``. In every cycle the builder chooses one
pending event. A pending decision is always chosen, so a decision is chosen
in the cycle after its event. Otherwise the next pending source is chosen in
round-robin order over the ring of overruns by port (0 first), lost headers
by port and uncorrectable words by table id, starting after the source
chosen last. After reset the search starts at the overrun of port 0. Because
decisions come at most once in 16 cycles, every pending event is chosen
within ``2 * NumPorts + 19`` cycles.

The chosen record is offered to the FIFO in the cycle after it is chosen. It
enters unless the FIFO holds 16 records in that cycle (a record taken from
the FIFO in the same cycle makes no room). An event whose source already
holds a pending event that is not chosen in the event's cycle is dropped. If
the pending event is chosen in that cycle, the new event becomes pending.

The master takes the oldest record from the FIFO in a cycle in which
``ENABLE`` is 1, fewer than 4 writes are outstanding and no write taken up
to the cycle of an error response is still outstanding (below). The record goes to slot
``A = (LOG_HEAD + n) mod LOG_SIZE``. Here ``n`` is the number of writes
outstanding in the take cycle, that is, taken in an earlier cycle and
without a response in an earlier cycle, and ``LOG_HEAD`` is the value read
in that cycle. The ring is full when ``(A + 1) mod LOG_SIZE`` equals
``LOG_TAIL`` or ``LOG_SIZE`` is 0, so the ring holds at most
``LOG_SIZE - 1`` records. A record taken while the ring is full is dropped.
Otherwise its write is outstanding from the cycle after the take through
the cycle of its response.

Record ``A`` is written to ``LOG_BASE + 32 * A`` as one 2-beat burst:
``awlen`` 1, ``awsize`` 4 (16 bytes), ``awburst`` INCR, ``awid`` 0, every
``wstrb`` set, record byte 0 in ``wdata[7:0]`` of the first beat and byte 16
in ``wdata[7:0]`` of the second. The write address and write data channels
run independently (data can lead its address), and each sends one transfer
in every cycle in which it has one and the slave is ready. ``valid`` and the
payload are held until ``ready``. ``bready`` is 1 in every open cycle, and
``bid`` is not checked. Responses return in issue order because every write
uses ID 0. For each OKAY response the head advances by one, modulo
``LOG_SIZE``.

A dropped record is counted in ``LOG_OVF`` and raises ``IRQ_LOG_OVF``.
Several drops in one cycle are all counted. A drop in cycle ``c`` is added
to ``LOG_OVF`` in ``c + 3``, so a clear that takes effect in ``c + 1`` to
``c + 3`` keeps it. The causes of a drop are:

* a record that meets a full FIFO;
* a record taken while the ring is full;
* an event that meets a pending event of its source;
* a record whose write got an error response, or was outstanding when one
  arrived.

An error response (SLVERR or DECERR) stops the engine. ``ENABLE`` is
cleared, ``BUSERR`` is set and ``IRQ_LOG_BUSERR`` is raised. The head stays
at the failed record, which is dropped and not written again. Every other
write taken up to the error's cycle completes on the bus, and its record is
dropped in the cycle of its response, whatever the response is. Records
still in the builder and the FIFO are kept. Writing ``ENABLE`` = 1 clears
``BUSERR``, and the engine resumes at the head once the writes outstanding
at the error have completed.

Clearing ``ENABLE`` stops new records and new takes. The outstanding writes
complete and advance the head as usual, pending events still enter the FIFO,
and the FIFO keeps its records until ``ENABLE`` is set again. A reset drops
every pending event, FIFO record and outstanding write without counting
them. The master drives no ``valid`` from the cycle the reset is asserted,
so the slave must be reset together with the block.

Per-stream filtering and gating
-------------------------------

Ethernet frames can be identified as streams and then filtered, gated and
metered as in IEEE 802.1Qci (Per-Stream Filtering and Policing). CAN frames
never enter these stages. The stages sit inside the lookup, so no fixed
delay ``D`` and no lookup latency changes. Each Ethernet port also gets an
end verdict, which carries the one check that needs the frame's length.

.. list-table:: Sizes
   :header-rows: 1

   * - item
     - large
     - small
     - formal
   * - stream identity entries (rated), buckets per way
     - 1,024, 512
     - 256, 128
     - 8, 4
   * - stream filters
     - 256
     - 64
     - 4
   * - stream gates, list entries per gate
     - 32, 16
     - 8, 16
     - 2, 4
   * - flow meters
     - 128
     - 32
     - 4

We depart from IEEE 802.1Qci in these points:

* Streams are identified only by the null stream and source stream methods
  of IEEE 802.1CB (MAC address and VID), not by IP fields.
* Gates have no ``IntervalOctetMax`` and no gate-closed-due-to-octets-exceeded
  option.
* The cycle time of a gate is always the sum of its list's intervals, and
  the list is never cut short by a shorter configured cycle time.
* A flow meter reserves bytes at the lookup and charges the frame's length at
  its frame end, as the policers do, instead of charging a known length at
  once. A bucket can therefore go below zero.
* The stages run only on frames that the ACL permits, so a frame dropped by
  the ACL is counted by no filter.

Stream identification
~~~~~~~~~~~~~~~~~~~~~

Each Ethernet port has a method per epoch in ``STREAM_METHOD`` (a per-epoch
global whose bits for ports at or above ``NumEth`` read 0): 0 none, 1
null stream (destination MAC and outer VID), 2 source stream (source MAC and
outer VID), 3 acts as none. The method is taken from the view of the
lookup's epoch tag when the lookup is dispatched, so a request queued
across a flip is identified by the method of the epoch that judges it. An
untagged frame has VID 0.

The stream identity table (table 9) is a hashed table like tables 1-5. Its
67-bit key is ``{port, method, vid, mac}`` with port in [66:62], method in
[61:60], vid in [59:48] and the MAC in [47:0]. Its result is the 8-bit
filter index. A lookup of a port whose method is none, a CAN frame, a miss,
a filter index at or beyond the build's number of filters, or a filter whose
priority spec does not match has no stream. A filter matches any PCP when
``pcp_any`` is set and otherwise only its ``pcp`` (an untagged frame has
PCP 0).

Stages
~~~~~~

The stages run for a lookup that has a stream and whose entry condition
holds: the action chosen by resolution steps 1-3 (the winner's or
``G.default_action``) permits, and no uncorrectable word was read by the
label, FDB, CAN route and stream identity tables, the scan or the filter
configuration. In this order, each stage seeing only what the earlier
stages passed:

#. The filter counts a matching frame.
#. A blocked filter (its flag in ``FILTER_BLOCKED``) drops the frame with
   ``stream.filter_blocked`` and counts it as not passing.
#. A filter with ``gate_en`` names a gate. A gate index at or beyond the
   build's number of gates acts as no gate. A gate whose sticky flag in
   ``GATE_CLOSED`` is set is closed. Otherwise its state is that of the
   gate's schedule in the view of the lookup's tag at the header's
   completion time (see `Stream gates`_). A closed gate drops the frame with
   ``stream.gate_closed`` and counts it as not passing. If the close came
   from the schedule (not from the flag or the restart state) and the
   gate's configuration in that view has ``closed_on_invalid``, the gate's
   sticky flag is set. An open gate, or no gate, counts a passing frame. An
   open list entry with ``ipv_en`` gives its internal priority value, which
   replaces ``queue`` in the descriptor.
#. A filter with ``meter_en`` names a meter. A meter index at or beyond the
   build's number of meters acts as no meter. The meter gives a color (see
   `Flow meters`_). Red drops the frame with ``stream.meter_drop`` and
   counts it as red. Yellow drops the frame with ``stream.meter_drop`` if
   the meter's ``drop_yellow`` is set, and otherwise sets
   ``stream.drop_eligible``.
#. The policer of resolution step 4 checks only a frame that the stages
   passed. A stream drop is never policed.

A stream drop sets ``permit`` and ``egress`` to 0. The descriptor's other
fields are those of resolution steps 1-3, with the internal priority value
in ``queue`` whenever the gate gave one. A decision that turns safe after
the stages ran (an uncorrectable trie word, policer or meter configuration
word) is the safe decision of step 1 and carries no stream flag, but the
counts, flags and meter reservation of its stages stand. An uncorrectable
stream identity entry or filter configuration word makes the decision safe
as in step 1, and the stages do not run.

The counts of a traffic lookup are applied in ``t0 + 41``, whether or not
its result is later taken by the release line. A host test lookup runs the
stages in its named view and gives the same descriptor, but it counts
nothing, sets no flag and reserves nothing in a meter. Its meter check may
refill the meter, which changes no color.

Sticky flags
~~~~~~~~~~~~

Each filter has a blocked flag, each gate a closed flag and each meter a
mark-all-red flag. They are runtime state shared by both views, read in
``FILTER_BLOCKED``, ``GATE_CLOSED`` and ``METER_RED`` and never written by
the host (a write to those registers gets SLVERR). Reset clears them. They
are set by traffic only:

.. list-table::
   :header-rows: 1

   * - flag
     - set when
     - set in cycle
   * - filter blocked
     - an oversize frame ends and the filter's ``block_oversize`` is set
     - ``f + D`` of the frame end ``f`` (its end verdict)
   * - gate closed
     - a traffic lookup is closed by the schedule and ``closed_on_invalid``
       is set
     - ``t0 + 35`` of that lookup
   * - meter mark-all-red
     - a traffic lookup's meter gives red and ``mark_all_red`` is set
     - ``t0 + 40`` of that lookup

A lookup reads every flag in ``t0 + 35`` and sees a flag set in an earlier
cycle. Flags therefore act in dispatch order: a lookup dispatched after
another sees the flags that the other set, whatever the completion order of
their headers. The condition of ``IRQ_STREAM`` holds in the first cycle in
which a filter's blocked flag or a gate's closed flag reads 1 after reading
0 (a flag set in cycle ``s`` reads 1 from ``s + 1``).

A flip at boundary ``b`` clears, in cycle ``b + 34``, the flag of every
filter, gate and meter whose configuration in the newly active view has
``clear_at_act`` set. That cycle follows every flag set by a lookup of the
old epoch and precedes every read by a lookup of the new epoch. A flag set
in ``b + 34`` itself is set after the clear. A flip is the only way to clear
a flag, so a host that unblocks a stream, or gives an index to another
stream, sets ``clear_at_act`` in the shadow and activates it.

Stream filters
~~~~~~~~~~~~~~

Filter configuration is banked (one word per filter and view), image
``filter_cfg_t``:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [2:0]
     - ``pcp``
     - priority spec
   * - [3]
     - ``pcp_any``
     - wildcard priority spec
   * - [8:4]
     - ``gate``
     - gate index
   * - [9]
     - ``gate_en``
     - the filter has a gate
   * - [16:10]
     - ``meter``
     - meter index
   * - [17]
     - ``meter_en``
     - the filter has a meter
   * - [33:18]
     - ``max_sdu``
     - maximum frame length in bytes, FCS included
   * - [34]
     - ``max_sdu_en``
     - the filter checks the maximum length
   * - [35]
     - ``block_oversize``
     - an oversize frame blocks the filter
   * - [36]
     - ``log``
     - a stream drop writes a log record
   * - [37]
     - ``clear_at_act``
     - a flip into this configuration clears the filter's flag

Each filter has six 64-bit counters, shared by both views: matching,
passing, not passing, passing SDU, not passing SDU and red. They are held in
one word per filter with an ``invalid`` bit. An uncorrectable counter word
is zeroed, flagged ``invalid`` and then updated, as a rule counter is. The
counters wrap modulo 2^64.

End verdict
~~~~~~~~~~~

Every frame end in cycle ``f`` on Ethernet port ``p`` that pairs with a
header (see `Frame ends`_) gets one pulse of ``end_valid_o[p]`` in cycle
``f + D``, with ``D`` the port's fixed delay. ``end_discard_o[p]`` is 1 in
that cycle when the header's decision was taken by the release line, its
stages ran (the filter counted it as matching), the filter's ``max_sdu_en``
is set in the view of the lookup's tag and the frame end's byte count is
above ``max_sdu``. Every other verdict keeps the frame (lost headers,
overruns, frames without a stream). A frame end with a failed FCS gets its
verdict as any other. The queue manager drops a frame with a discard
verdict. The header's decision is due at ``c + D``, no later than
``f + D``, so the verdict never waits.

A frame whose stages ran counts as passing SDU or, with a discard verdict,
as not passing SDU. An overrun frame and a frame closed without a frame end
count in neither. These counts are applied under the timing rule of a
charge (see `Policers`_). A discard verdict with ``block_oversize`` set
blocks the filter in cycle ``f + D``.

Stream gates
~~~~~~~~~~~~

Gate configuration and lists are banked (table 11). Target 0 is the
configuration of gate ``g`` at index ``g``, image ``gate_cfg_t``:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [63:0]
     - ``base``
     - base time in ns
   * - [64]
     - ``initial_open``
     - state before the base time
   * - [65]
     - ``restart_open``
     - state while a record restarts
   * - [66]
     - ``closed_on_invalid``
     - a close by the schedule sets the sticky flag
   * - [67]
     - ``clear_at_act``
     - a flip into this configuration clears the gate's flag
   * - [72:68]
     - ``length``
     - list entries in use, 0 to the build's list size

Target 1 is list entry ``i`` of gate ``g`` at index ``g * L + i``, with
``L`` the build's list size (16, 16 and 4), image ``gate_entry_t``:
``[31:0]`` interval in ns, ``[32]`` open, ``[35:33]`` internal priority
value, ``[36]`` ``ipv_en``.

The schedule of gate ``g`` in view ``v`` at time ``T`` (integer ns) is:

* with ``length`` 0, or ``T < base``: ``initial_open``, no internal priority
  value;
* otherwise, with ``C`` the sum of the first ``length`` intervals (the
  cycle time) and ``x = (T - base) mod C``: the entry ``i`` with
  ``S(i) <= x < S(i) + interval(i)``, where ``S(i)`` is the sum of the
  intervals before entry ``i``.

A lookup is judged at ``time(c)`` of its header's completion cycle ``c``.
The request carries ``time(c)`` [31:0] (``time_lo``) and the jump
generation of cycle ``c`` (``jump_gen``), and the lookup rebuilds the full
time from the timebase when it reads the gate. The judgement is exact to the
nanosecond while every interval is at least ``GateMinNs`` = 1,024 ns and
``INCR`` is at most 3 ns per cycle.

The hardware keeps a record per gate and view, which holds the previous,
current and next intervals of the schedule and advances as time passes.
A record restarts when one of these events touches it:

* a command that writes the gate's configuration or list (write, fill,
  repair) restarts the gate's record of the shadow view;
* SYNC restarts every record of the shadow view;
* a timebase ``STEP`` or ``ADJUST`` restarts every record of both views;
* the end of initialization starts every record.

A lookup gets its gate's ``restart_open`` state, with no internal priority
value and never setting the sticky flag, when its record is restarting, when
its request's ``jump_gen`` differs from the record's, or when the rebuilt
time falls outside the record's three intervals. ``JUMP_GEN`` (8 bits,
0 after reset) is incremented in the cycle in which a ``STEP`` or
``ADJUST`` changes the timebase (``w + 5``), whatever the value written
(an ``ADJUST`` of 0 included), so a header that completes in
that cycle carries the new value. A request completed before a jump is
therefore always judged by the restart state. Every record that an event
touches has restarted within ``2 * NumGates * GateRestartCycles`` cycles of
the event (16,384, 4,096 and 1,024 cycles in the three builds) unless a
later event touches it again. ``STREAM_STATUS.GATE_RESTART`` reads 1 while
any record is restarting, so also from the open cycle until every record
has started. A record whose list holds an entry below
``length`` with an interval under ``GateMinNs`` (only possible for entries
never written since reset), or whose configuration or list word is
uncorrectable, stays in the restart state until a write, repair, SYNC or
jump touches it again. Both views' records
run all the time, so a flip changes the schedule in force at the boundary
with no restart. The host should wait for ``GATE_RESTART`` to read 0 before
it arms an activation that changes a gate.

A command that writes a list entry with an interval under ``GateMinNs``, or
a configuration with ``length`` above the build's list size, is answered
``ST_BAD_VALUE`` and writes nothing (a fill checks its data before its first
write). The ``CMD_GO`` write then gets SLVERR.

Flow meters
~~~~~~~~~~~

Each meter has a configuration per view (table 12, target 0), image
``meter_cfg_t``:

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - [31:0]
     - ``cir``
     - committed rate, 2^-32 bytes per ns
   * - [63:32]
     - ``cbs``
     - committed burst, bytes
   * - [95:64]
     - ``eir``
     - excess rate
   * - [127:96]
     - ``ebs``
     - excess burst
   * - [128]
     - ``coupling``
     - committed overflow refills the excess bucket
   * - [129]
     - ``color_aware``
     - a frame with DEI 1 enters as yellow
   * - [130]
     - ``drop_yellow``
     - yellow frames are dropped
   * - [131]
     - ``mark_all_red``
     - a red frame sets the meter's flag
   * - [132]
     - ``clear_at_act``
     - a flip into this configuration clears the meter's flag

and one shared state (target 1, read only, image ``meter_state_t``):
committed tokens ``Tc`` [63:0] and excess tokens ``Te`` [127:64] (signed,
2^-32 bytes), committed and excess reserved bytes ``Vc`` [159:128] and
``Ve`` [191:160], last update ``U`` [255:192].

* Refill at time ``t``: ``e = t - U`` if ``t >= U``, else 0, capped at
  2^24. ``Tc' = Tc + cir * e``. If ``Tc'`` is above ``cbs * 2^32``, ``Tc``
  becomes ``cbs * 2^32`` and the overflow ``O = Tc' - cbs * 2^32``,
  otherwise ``Tc = Tc'`` and ``O = 0``. ``Te = min(Te + eir * e + (coupling
  ? O : 0), ebs * 2^32)``, except that a ``Te`` already above the cap is not
  raised. ``U = t``. The configuration of the lookup's view is used by a
  check, the active view's by every other operation. A sweep refills every
  meter at least every 2^20 ns.
* Check: refill with ``time(t0 + 26)``. A meter whose mark-all-red flag is
  set gives red. Otherwise the frame is green if it enters green (not
  ``color_aware``, or DEI 0) and ``Tc > Vc * 2^32``, else yellow if
  ``Te > Ve * 2^32``, else red. A committed check of a frame that the
  stages pass (green, or yellow without ``drop_yellow``) adds the frame's
  reservation to ``Vc`` (green) or ``Ve`` (yellow). The reservation is the
  frame's ``length_hint``, or the ``MAX_FRAME`` of cycle ``t0 + 26`` when
  the hint is 0.
* Charge at the frame end of a frame that reserved: refill, subtract the
  byte count from the bucket that admitted the frame, and its reservation
  from that bucket's reserved bytes, which saturate at 0. A frame closed
  without a frame end, or with a failed FCS, releases its reservation only.
  Charges follow the timing rule of policer charges (see `Policers`_) and
  reach the meter through their own path, so a frame that a meter and a
  policer both admitted is charged to both.
* An uncorrectable state word is repaired to empty buckets (all four values
  0, ``U = t``) before use, so that check gives red. An uncorrectable
  configuration word read by a check makes the decision safe, and the check
  changes nothing.
* A meter index at or beyond the build's count is never checked, and a
  charge of such an index is ignored. A charge, close or sweep step whose configuration word is
  uncorrectable skips the refill and the caps, sets ``U = t`` and applies
  the rest.
* A burst of 2^31 bytes or more acts as 2^31 - 1 bytes.

A meter reservation stands when a later stage drops the frame (the
policer, or a decision that turns safe), and its frame end charges or
releases it like any other. A frame whose decision overruns releases its
meter reservation at once, as its policer reservation. Each bucket admits
within 0.1% of rate times
time plus burst, or within one maximum frame, whichever is larger, for rates
from 1 Mb/s to 1 Gb/s.

Stream log records
~~~~~~~~~~~~~~~~~~

A traffic decision with a stream drop whose filter has ``log`` set makes a
record with cause 7 (stream). The cause order of a decision is safe,
stream, policer exceed, deny, so a stream drop of a filter without ``log``
can still make a deny record when the action asks for a log. In a stream
record, bytes 8-25 and 27 are as for a deny record, and bytes 28-31 hold the
filter index in [7:0] and the descriptor's ``stream`` bits
(``meter_drop`` [8], ``gate_closed`` [9], ``filter_blocked`` [10]).

Stream registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0028
     - ``STREAM_SIZE``
     - RO
     - build
     - [15:0] stream identity buckets per way, [31:16] filters
   * - 0x002C
     - ``GATE_SIZE``
     - RO
     - build
     - [7:0] gates, [15:8] list entries per gate, [31:16] meters
   * - 0x0800 + 4k
     - ``FILTER_BLOCKED[k]``, k = 0-7
     - RO
     - 0
     - bit ``i``: filter ``32k + i`` blocked
   * - 0x0820
     - ``GATE_CLOSED``
     - RO
     - 0
     - bit ``g``: gate ``g`` sticky closed
   * - 0x0830 + 4k
     - ``METER_RED[k]``, k = 0-3
     - RO
     - 0
     - bit ``i``: meter ``32k + i`` marks all frames red
   * - 0x0840
     - ``STREAM_STATUS``
     - RO
     - 0
     - [0] ``GATE_RESTART``, [15:8] ``JUMP_GEN``

Flag registers are mapped for the build's counts only (``FILTER_BLOCKED[k]``
for ``32k`` below the number of filters, ``METER_RED[k]`` likewise).

Reset and initialization
------------------------

Asserting ``rst_ni`` sets every register to its reset value, abandons every
frame, lookup, command, test lookup and log write in flight (no descriptor
is given for a header completed before the reset) and closes every port.
After the release, the block writes the boot image, then opens the ports.
The boot image is:

* ACL rows of both banks: value 0, mask 0, valid 0 (never match); actions
  of both banks 0 (drop);
* globals of both banks 0 (drop, zero egress, router MAC 0);
* policer configuration of both banks 0; policer state empty; rule counters
  0;
* every hashed entry, trie node, entry and result with both bits clear and
  zero content, and no poison marks;
* trie roots invalid, epoch 0, timebase 0;
* stream identity entries as the other hashed entries; filter, gate, list
  and meter configuration of both banks 0 (no gate, no meter, lists of
  length 0); filter counters 0; meter state empty; every sticky flag 0;
  ``JUMP_GEN`` 0.

Every frame after the open cycle, until the host loads a policy, is dropped
with ``no_match`` and ``default_route``.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - a read and a write of one register accepted in one cycle
     - the read returns the value before the write
   * - two host writes
     - served one at a time in arrival order; a held write (``CMD_GO``,
       a write in DRAIN, ``TEST_GO`` while busy) holds the ones behind it,
       while reads go on
   * - a command while its table's engine is busy (scrub, walk, moves)
     - held until the table is ready; ``CMD_STATUS.BUSY`` reads 1
   * - a shadow write during DRAIN
     - held until DRAIN ends, then performed
   * - a shadow write during HELD, WALK, ARMED or SYNC
     - SLVERR, nothing changes
   * - a test lookup across a flip
     - uses the view named in ``TEST_VIEW``
   * - a shadow-view test lookup during SYNC
     - sees a key's old entry, a miss or its new entry
   * - an ACL write or fill and an epoch change between its acceptance
       and a word's write
     - ``ST_PROTECT``, no word written from then on
   * - a test lookup and a command in flight
     - order free unless the host waits for ``TEST_STATUS.DONE``
   * - scrub and a host write of one word
     - serialized by the table's sequencer in either order; the word ends
       with the host's content
   * - an insertion move and a lookup
     - the lookup finds every entry of its view
   * - a lookup and the flip
     - the lookup uses its epoch tag throughout
   * - a late-arm compare and the end of a walk in one cycle
     - rejected as late
   * - a DISARM accepted in the cycle of a flip decision
     - the flip proceeds and DRAIN follows
   * - an event and a clear of its counter accepted in one cycle
     - the counter reads the number of events of that cycle (1 for every
       counter but ``FE_FCS``)
   * - an interrupt condition and its W1C in one cycle
     - the status bit stays set
   * - a frame end and a header completion on one port in one cycle
     - the frame end belongs to the new header
   * - a policer check and a charge less than 256 cycles apart
     - applied in either order
   * - a counter update and a host write of that counter
     - applied in either order
   * - a key arrives at a full queue while the head leaves
     - the key is kept
   * - a ``LOG_TAIL`` write and a head advance in one cycle
     - the full test uses the tail from the cycle after the write
   * - a log error response and a ``LOG_CTRL`` write in one cycle
     - the write takes effect first, then the error clears ``ENABLE`` and
       sets ``BUSERR``
   * - a log event and a write that clears ``ENABLE`` in one cycle
     - the event makes a record
   * - a filter counter update and a host write or read of that filter's
       counters
     - applied in either order; a read returns all three counters of its
       target from one update state
   * - a meter check and a charge of one meter less than 256 cycles apart
     - applied in either order, as for policers
   * - a policer or meter state read or repair and a check, charge or
       close of it less than 256 cycles apart
     - applied in either order
   * - two lookups that set and read one sticky flag
     - dispatch order: the later dispatch sees the earlier one's set
   * - a flag set and the flip clear of that flag in one cycle
     - the clear first, so the flag ends set
   * - a lookup and the restart of its gate record
     - the restart state, as long as the record restarts
   * - a request in flight across a ``STEP`` or ``ADJUST``
     - its ``jump_gen`` is stale, so its gate gives the restart state
   * - a gate write in the shadow and a lookup of the active view
     - unaffected, because only the shadow record restarts
