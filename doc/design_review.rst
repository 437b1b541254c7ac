Design review
=============

The architecture was reviewed before any design work by reviewers who had
only the requirements and the plan. Each finding below comes with a case
that fails on the unfixed plan. All were fixed in the architecture before the
RTL started. Rows R1 to R10 come from that review. Rows L2 to L6 were found
later, while the interface was being specified, and got the same treatment.
Rows Q1 to Q5 come from the review of the plan for per-stream filtering and
gating, held the same way before that feature's design work.

The protocol models (``model/epoch.m`` and ``model/hash_move.m``) found
rows E1 to E4 and H2 to H4 against the plan, each with one decision of the
protocol turned off. Their first finding, a kick path that revisits a slot,
is row L1.

A covering test that does not exist yet is marked "not written yet". Its
planned name is the one used in ``verification.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - The activation time was compared with the timebase of the previous
       cycle. With an increment of 2.5 ns, ``time(b-1)`` = 39,997.5 and
       ``time(b)`` = 40,000, an activation at 40,000 (on the boundary) or
       39,998 flipped one slot late, 16.8 cycles after the time.
     - high
     - In cycle ``b-1`` the controller compares the registered look-ahead
       ``time_next`` with the activation time, so the flip lands at the
       first boundary ``b`` with ``time(b) >= T``.
     - ``top_flip_sweep`` (one activation at each cycle position of a
       slot, on the boundary included, with the never-early and 16-cycle
       checks), ``top_all_ports_act`` and ``top_all_ports_act_small`` (on
       a boundary, mid-slot and at phase 15 under minimum-size frames on
       every port), ``top_step`` (steps backward, forward and to one
       nanosecond short of the time while armed), unit test
       ``epoch_ctrl`` (this case at 40,000 and 39,998) and the proofs
       ``epoch_flip`` and ``top_epoch`` (the view changes only into the
       first cycle of a slot)
   * - R2
     - A late arm was checked only at boundaries. With the time reached at
       cycle 16,004, a walk ending at 16,008 and the boundary at 16,016, the
       arm flipped although the walk was running at the activation time.
     - high
     - The same compare runs in every cycle and rejects the arm at once if
       the time is reached while the arm is held or walking.
     - unit test ``epoch_ctrl`` (time reached while held and while
       walking), ``walk_top`` (activation time reached during the walk is
       rejected as late), ``top_step`` (a timebase step past the time
       during the walk is rejected as late) and ``cex_rearm``
   * - R3
     - Banked RAMs were not initialized after reset. After power-up, ACL
       rows, actions and policer configuration held random words, the first
       frames got random permits and egress masks, and scrub flooded the
       log.
     - high
     - After reset a boot image is written into both banks of every banked
       RAM, roots and globals are reset to drop, and the ports open only
       afterwards.
     - ``top_random_init`` (random initial state, every decision before the
       first activation checked), ``top_reset`` (trie and ACL words read
       the boot image after resets in a walk and in a trie fill),
       ``make gate-sim-reset`` (the netlists leave a reset started from
       unknown values with every control output known)
   * - R4
     - An orphan frame end shifted every later charge. The header of a
       1,518-byte frame arrived during initialization (ready low), and its
       frame end after the open cycle was paired with the next frame, so
       every later charge on that port was off by one.
     - high
     - Each port keeps an open-header flag. A frame end pairs only with its
       port's open header, an orphan is discarded and counted, and a
       missing one closes the frame and releases its reservation.
     - ``top_frame_end`` (a frame end dropped, repeated, offered during
       reset and initialization, and in the cycle of the next header;
       ``FE_ORPHAN`` and ``FE_MISSING`` against the harness), the
       frame-end pairing of every harness test, and the unit test
       ``frame_end`` (every port at once against an event model)
   * - R5
     - Read-modify-writes re-encoded uncorrectable words. A double-bit error
       in a policer token count was refilled and written back with fresh
       check bits as about -2^63, the policer denied forever and scrub saw a
       clean word.
     - high
     - No read-modify-write re-encodes an uncorrectable word. A policer
       word is repaired to an empty bucket, a counter is zeroed and flagged,
       moves and SYNC skip the word, and table words stay poisoned until a
       host repair.
     - unit tests ``hash_table`` (uncorrectable bucket words and stash
       entries kept through scrub and SYNC), ``hash_cuckoo`` (uncorrectable word on a kick path) and
       ``acl_scan`` (scrub leaves a poisoned word poisoned) cover the
       table part, and ``policer`` the policer state words (flipped while
       idle, with a check and a charge in flight, and found by the sweep);
       ``top_ecc_rmw`` (two flipped bits in a policer state word with
       frames in flight, in a rule counter word and in a policer
       configuration word) covers policers and counters, and the unit test
       ``rule_counters`` a counter word met by a read, an update and scrub
   * - R6
     - The checksum of a hashed table was the XOR of per-entry CRCs, which
       is linear. With {A->3, B->7} expected and {A->7, B->3} in the shadow,
       the XORs are equal, the arm passed, and A's frames got B's label.
     - high
     - Sum modulo 2^32 of the per-entry CRC-32.
     - ``walk_top`` ({A->3, B->7} expected and {A->7, B->3} loaded is
       rejected with the mismatch bit of that table)
   * - R7
     - 128 expanded trie nodes could not hold the rated prefixes.
       10.k.1.0/24 for k = 1 to 127 needs 129 nodes, and the worst case is
       3,074 nodes per view, about 25 Mbit as full arrays.
     - high
     - Compressed stride-8 nodes (run bitmap and packed entries), larger
       pools, and a lookup budget of 52 cycles.
     - unit tests ``trie_large`` (two worst-case spreads of 512 IPv4 and
       256 IPv6 prefixes on the large build) and ``trie`` (the same at the
       small build's sizes, and a vehicle routing set)
   * - R8
     - Trie protection by membership bits while lookups follow pointers. A
       shadow node 5 pointed to node 9 with bits 00. After the flip node 9
       was live but outside the active view, so a later host write to it
       rerouted active traffic.
     - high
     - Lookups check their tag's bit on every node, entry and result, and a
       clear bit is a miss with ``lookup_fault``. No host write can set an
       active bit.
     - unit test ``trie`` (lookups check membership, faults on a clear
       bit, writes to active items refused) and ``top_protect`` (refused
       writes change no decision)
   * - R9
     - A policer shared by several ports admitted one uncharged frame per
       port. Ten ports started 1,518-byte frames together into one 1 Mb/s
       policer with a 1,600-byte burst. All ten checks saw a full bucket, and
       15,180 bytes were admitted against a limit of 3,243.
     - medium
     - Each admitted frame reserves its expected length until its frame
       end. A frame is admitted while tokens minus reservations are
       positive.
     - ``top_policer_shared`` (one policer shared by every Ethernet port,
       frames started in one cycle, admitted bytes against the limit)
   * - R10
     - Policer and counter updates raced frame-end charges. A charge read
       policer 7 at ``c`` and wrote at ``c+k``, a check read it at ``c+1``
       and wrote the pre-charge count at ``c+1+k``, so 1,518 bytes were
       never charged.
     - medium
     - One fixed-depth read-modify-write pipeline per stateful RAM, with
       forwarding from a write to a read of the same index.
     - unit test ``policer`` (checks and frame ends of one policer a cycle
       apart and within 64 cycles, sweeps meeting them, every outcome
       against a model); ``top_policer_rmw`` (a frame end swept cycle by
       cycle across the check of another frame on one policer, counter
       sums against the model)
   * - L1
     - A cuckoo path that revisits a slot destroyed an active entry. The
       new key's path ran from slot 3 (entry A) to slot 9 (entry B), whose
       other place was slot 3 again. The search counted slot 3 as freed by
       A's move, so the backward execution wrote B over A before A had
       moved.
     - high
     - The read-only search never uses a slot already on its own path. It
       tries another victim or reports ``ST_FULL``.
     - unit test ``hash_cuckoo`` (a path whose victim's other place
       revisits a slot on the path, with lookups checked during the
       moves)
   * - L2
     - The trie pools were too small for a full replacement policy beside
       the active one, so a complete policy change had to be split across
       two activations and some frames saw a mix.
     - high
     - Pools and buckets hold two disjoint full rated sets, one per view.
     - unit tests ``trie_large`` and ``trie``, whose capacity cases hold
       two full spreads at once, and ``hash_full``, whose hashed tables of
       both builds hold two disjoint rated policies at once through two
       policy changes
   * - L3
     - A repair let the host change the active policy. Repairing an
       uncorrectable trie entry with new content changed the active view's
       routing without an activation.
     - high
     - A repair writes the shadow content and leaves the word poisoned for
       the active view, so active lookups keep the safe action until a
       checked activation replaces it.
     - unit tests ``acl_scan`` (a repair of the active bank is refused and
       writes nothing, a shadow repair lands at the flip), ``trie`` (a
       repaired word keeps ``ue`` in the active view and reaches lookups at
       the flip, its mark ends with a later shadow write or SYNC, and a
       repair of a good active word with new content is refused) and
       ``hash_table`` (an uncorrectable word and a stash entry repaired stay
       uncorrectable for active lookups and finds through scrub and SYNC,
       are seen by shadow lookups and the shadow walk, become active at the
       flip and lose their mark at the next SYNC; a good word, a misplaced
       key and a key stored elsewhere are refused), and ``top_repair``
       (trie, label and ACL words repaired under traffic, active repairs
       refused, active lookups safe until the checked flip, no safe
       decision after it)
   * - L4
     - The checksums left out the trie's packed entries. A wrong child
       pointer or result index in the shadow passed the walk and
       misrouted traffic after the flip.
     - high
     - The trie checksum covers nodes, packed entries, results and roots,
       each with its membership.
     - ``walk_tables`` and ``walk_top`` (the trie checksum over nodes,
       entries, results and roots equals zlib's over the specification's
       serialization) and ``walk_tables`` (one wrong result index in a
       shadow entry gives zlib's checksum of the wrong image, not the
       expected one) and ``top_walk_entry`` (a wrong child pointer or
       result index written into a shadow entry through the host port
       rejects the arm on the trie's checksum and keeps the old epoch
       under traffic; the restored entry flips)
   * - L5
     - A missing frame end on a port that then went quiet kept its
       reservation forever. A policer shared with other ports lost that
       many bytes of headroom for good.
     - medium
     - An open header closes after the open-header timeout
       (``HDR_TIMEOUT``), releases its reservation and is counted.
     - ``top_frame_end`` (a port goes quiet with its reservation open, and
       the policer state is read before and after ``HDR_TIMEOUT``)
   * - L6
     - Repairing a policer word left a negative or wrapped reservation
       count. A frame end released a reservation taken before the repair,
       and the count wrapped to about 2^32, so the policer denied everything.
     - medium
     - The reservation count saturates at zero on every release.
     - ``top_ecc_rmw`` (frame ends after a policer state word was repaired
       to an empty bucket, reserved bytes read back as 0)
   * - E1
     - The shadow was locked only at WALK, and the arm did not wait for the
       command engine. An insert taken in the cycle before the arm landed
       after the walk had passed its bucket, so the flip activated an entry
       that the checksum never covered.
     - high
     - The lock starts at the arm (HELD), and HELD lasts until no table
       command is in flight.
     - unit test ``epoch_ctrl`` (HELD holds while the engines are busy);
       ``cex_arm_engine`` (insert and delete offered back to back with
       the arm, the walk must cover them); proofs ``epoch_flip`` (shadow
       locked in HELD, WALK and ARMED, WALK only with the command engine
       idle), ``host_cmd`` and ``top_cmd_path`` (no write in flight at a
       flip), ``acl_view``, ``policer_view``, ``hash_view`` and
       ``trie_view`` (the active view holds between flips); ``make
       mutants`` rows M42 and M43 (HELD does not wait, no lock in HELD)
       fail ``epoch_ctrl``, which ``cex_arm_engine`` cannot reach through
       the ports
   * - E2
     - The arm did not wait for an abandoned walk. Arm, disarm in mid-walk
       and arm again at once started a second walk while the first still
       ran, and the first one's completion could arm with a checksum of
       the shadow as it was before the disarm.
     - high
     - Each table restarts its walk from the beginning at every walk start
       and drops the step in flight. A completion outside WALK is dropped.
     - ``cex_rearm`` (re-arm after a disarm at 46 walk positions, with and
       without a shadow change in between, and after a late reject);
       ``make mutants`` rows M45, M46 and M47 fail ``cex_rearm``, whose
       deleted key lies in bucket 0 of both ways
   * - E3
     - Writes accepted in DRAIN were performed at once. A shadow write just
       after the flip changed an item that the lookup dispatched one slot
       earlier, still of the old epoch, had yet to read.
     - high
     - Writes to shadow state wait until DRAIN ends and take their shadow
       view when they are performed.
     - ``cex_drain_hold`` (default action written two cycles after the
       flip, against a test lookup dispatched at ``b - 16``) and
       ``top_cuckoo_flip`` (an insert written two cycles after the flip
       is answered after DRAIN and lands in the new shadow view); proofs
       ``top_globals`` (``make formal-slow``, the old view's globals hold
       through DRAIN), ``acl_view``, ``policer_view``, ``hash_view`` and
       ``trie_view``; ``make mutants`` row M48 (writes in DRAIN performed
       at once) fails ``cex_drain_hold``
   * - E4
     - DRAIN one cycle shorter than the last old-epoch read. A held write
       landed in the cycle of that read.
     - high
     - DRAIN lasts 53 cycles, at least the 36 that the last old-epoch lookup
       needs.
     - ``cex_drain_hold`` (write answered at ``b + 54``, state DRAIN
       until then) and unit test ``epoch_ctrl``; proofs ``top_globals``
       (``make formal-slow``, DRAIN lasts exactly 53 cycles after every
       flip) and ``top_epoch`` (every read of a lookup by ``t0 + 52``);
       ``make mutants`` rows M49 and M50 (DRAIN 52 and 36 cycles) fail
       ``cex_drain_hold``
   * - H2
     - A kick path executed from the new key's end overwrote each victim
       before it had moved, so a lookup of that key missed.
     - high
     - The path is executed from its free end backward, and each move
       writes the new place before it frees the old one.
     - unit test ``hash_cuckoo`` (lookups of the moved key in every state
       of a move, two copies seen between its two writes),
       ``top_cuckoo_flip`` (a two-kick chain through entries of both
       views while traffic looks them up); ``make model`` with
       ``ExecuteForward`` or ``ClearBeforeWrite``; ``make formal-bug``
       (the hold check of ``hash_view`` fails on a copy that clears the
       old place first); ``hash_view`` (``make formal``)
   * - H3
     - A scrub read a bucket, an insert wrote it, and the scrub's write-back
       restored the old word, so the inserted entry was lost.
     - high
     - The table's sequencer runs one job at a time. A scrub read and its
       write-back are atomic, and nothing runs between a search and its
       moves.
     - unit tests ``hash_table`` and ``hash_cuckoo`` (inserts and kick
       paths with scrub running, every entry found afterwards);
       ``hash_view`` (``make formal``)
   * - H4
     - Moves ran during WALK. The walk counted a moved entry twice or
       missed it, depending on the order of the move and the walk.
     - high
     - No insert is performed in HELD, WALK or ARMED.
     - ``walk_top`` (insert refused while armed), ``cex_arm_engine``;
       ``hash_view`` (``make formal``); ``make mutants`` row M44 (no lock
       in WALK) fails ``cex_arm_engine``
   * - Q1
     - The meter and the policer committed on each other. With a red
       stream meter and an ACL policer P holding tokens, the commit at
       t0+45 was 1 because the meter color was not known yet, P admitted
       and reserved 1,518 bytes, and the decision was a drop. P's
       reservation was then charged for a dropped frame or never released,
       and after two such frames P (burst 3,000 bytes) dropped everything.
     - high
     - The meter comes first. It commits in t0+35 on the verdicts known by
       then, its registered color joins the policer's commit in t0+45, and
       the decision record has a meter-reserved bit of its own, so the
       frame end always charges or releases the meter. A meter
       reservation stands when the policer drops the frame.
     - ``top_meter_police`` (a red meter beside an ACL policer, and a
       green or yellow meter beside an exceeding policer, both states read
       back against the models, every reservation zero after the traffic)
   * - Q2
     - The stream key was formed at parse time. Port 0's header completed
       at b-10 and its key was written at b-4 with epoch 0's method none.
       It was dispatched at b+16 with tag 1, whose method is null stream
       with an entry that leads to a closed gate, so the frame skipped the
       stream stages and was permitted, judged by two epochs.
     - high
     - The request carries the raw fields, and the stream stage forms the
       key at dispatch from the method of the tag's view.
     - ``top_stream_flip`` (methods, filters and gate lists changed by a
       flip with keys queued across it); the decision-view proof extended
       to the stream stages
   * - Q3
     - The sticky flags were shared by both views and cleared by host
       writes. Filter 5 of stream X was blocked by an oversize frame. A
       host clear was either refused, so X stayed blocked until reset, or
       changed active decisions at a write. After a flip that gave index 5
       to stream Y, Y was dropped as blocked.
     - high
     - The flags are runtime state that the host cannot write. A flip
       clears the flag of every index whose newly active configuration has
       its clear-at-activation bit set.
     - ``top_stream_sticky`` (block, sticky close and mark-all-red cleared
       by a flip, kept by a flip without the bit, a reused index, a host
       write to a flag register refused)
   * - Q4
     - The gate records assumed that time only moves forward. With a list
       open 2 us and closed 2 us, the record at 12.5 us held [10, 16). An
       ADJUST of -4 us brought the time to 8.5 us, and frames completing in
       [8.5, 10) us lay in none of the record's intervals for about 5.5 us,
       so they were dropped or passed wrongly.
     - high
     - Every STEP and ADJUST restarts the records, and requests carry a
       jump generation. A stale generation, a restarting record or a time
       outside the three intervals gives the configured restart state,
       which never sets a sticky flag.
     - ``top_stream_jump`` (steps and adjusts in both directions across
       gate edges with frames in flight); unit test ``stream_gate``
   * - Q5
     - The sticky flags acted in lookup order, not completion order. Frame
       A completed at R+11 while the gate was closed but was dispatched at
       R+272. Frame B completed at R+14 after the gate opened and was
       decided at R+132. A's sticky set at R+317 could not act on B, which
       completed later.
     - medium
     - The specification states that a flag acts on the lookups that read
       it after the cycle that set it, which is dispatch order, and the
       reference model follows dispatch order.
     - ``top_stream_sticky`` (two ports racing a sticky set, checked
       against the model's dispatch order)
