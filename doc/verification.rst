Verification plan
=================

We verify Wight-ACL against one transaction-level reference model
(``dv/model``), written from ``interface.rst`` without reading the RTL.
Where the model and the RTL disagree, the specification decides which one is
fixed. Expected values always come from the model or from an independent
implementation: scapy for parsed fields, ``zlib.crc32`` for checksums, and a
plain Python longest-prefix match for the trie. Every unit has a testbench
of its own, the host port (``wg_host_*``) one for its whole register file,
and everything is checked again through ``wg_top``.

Every test is self-checking. It prints ``TEST PASSED`` only after all its
checks ran, prints ``TEST FAILED`` with the reason on the first mismatch,
and has a cycle watchdog. A missing input file, an unparsed line or a
time-out is a failure. Randomness comes from ``$urandom`` seeded by the
seed, and each test lists its fixed seeds. Every testbench is written for
the simulator and for Verilator, which measures coverage.

Every test lives in ``dv/unit/<test>`` with its file list. A test that draws
random numbers has a ``seeds`` file (seeds 1, 2 and 3, or 1 and 2 for the
simulation runs of the proof harnesses), and the others run on seed 1. The
top module is ``tb_<test>`` unless a file ``top`` names another, and a file
``plusargs`` gives the test's run-time settings. ``make test`` runs them all.

Unit tests
----------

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
       against zlib vectors; interrupt set, W1C and set winning over clear,
       with ``IRQ_STREAM`` also raised by a filter's or a gate's flag rise
   * - ``host_counters``
     - ``wg_host_counters``
     - reads of every counter and of unmapped addresses against a model of
       the register map, under random events and clears, with clears in
       the cycle of an event and several failed-FCS frame ends in one cycle
       added into ``FE_FCS``; ``FE_FCS`` is then loaded by force near the
       top and must saturate
   * - ``timebase``
     - ``wg_timebase``
     - accumulation, increment, adjust and step timing against a 96-bit
       model, look-ahead equal to the next value, and the jump pulse and
       jump generation counted in the first cycle of every stepped or
       adjusted time, through a wrap of the generation
   * - ``eth_parser``
     - ``wg_eth_parser``
     - 1,422 scapy-built frames with scapy's fields (tags, IPv4 options
       and fragments, IPv6 extension headers, non-first IPv6 fragments whose
       data reads as further headers, cuts at many lengths, runts, length
       hint), back to back and with random gaps and junk outside ``tkeep``
   * - ``eth_parser_hint``
     - ``wg_eth_parser``
     - the length hint for every IP length field around the point where it
       saturates at 65535, in snoops of up to 128 bytes
   * - ``can_keygen``
     - ``wg_can_keygen``
     - random records on every CAN port against a model of the request
   * - ``calendar``
     - ``wg_calendar``
     - slot map of each build, CAN rotation, the boundary-cycle rule, the
       wait bound, full queues with the head leaving in the same cycle,
       test lookups in spare slots
   * - ``epoch_ctrl``
     - ``wg_epoch_ctrl``
     - every cycle against a model of the epoch sequence and of the
       timebase: the flip at each cycle position of a slot (case R1 of the
       design review included), late arm, time reached in HELD or WALK,
       checksum mismatch and uncorrectable word in the walk, disarm in every
       state and at the flip decision, SYNC, steps and adjusts while armed,
       HELD waiting for busy engines, DRAIN length, and the stream flag
       clear with the newly active view 34 cycles after every flip
   * - ``lookup_ctl``
     - ``wg_lookup_ctl``
     - large and small builds side by side against table models: the key,
       epoch and start of every label, route, trie and ACL read, and the
       context handed to resolve, with an uncorrectable word injected at
       each of the eight table reads; FDB, CAN, trie and test lookups; the
       policer check of t0 + 36 (who is checked, the policer, the view, the
       CAN payload, the length hint or ``MAX_FRAME``) and the ACL key handed
       with the context, and the uncorrectable words of the hashed reads
       handed to the stream entry condition
   * - ``resolve``
     - ``wg_resolve``
     - 20,000 lookups against a model of the merge rules: safe action, no
       match, default route, trie fault, own and route tunnel, test lookups,
       globals changed between lookups; the commit of t0 + 45, an exceed,
       an uncorrectable configuration word and a check cancelled by a trie
       word merged into the write, and the decision record beside it. Some
       lookups carry a stream outcome with every flag and field drawn, so a
       stream drop and the internal priority value reach the descriptor, a
       safe decision carries no stream flag, and the policer check of a
       stream drop is cancelled
   * - ``rr_arbiter``
     - ``wg_rr_arbiter``
     - widths 1, 2, 3, 5, 11 and 61 against a model that searches on from
       the last grant, with request density, enable rate and requests held
       until granted changing every 200 cycles, and a reset in the middle
       of the run; the bound of ``Width`` enabled cycles by its assertion
   * - ``frame_end``, ``frame_end_formal``
     - ``wg_frame_end``
     - 60,000 cycles of every Ethernet port at once, in the large build and
       in the formal build's two ports, against an event model
       of the frame-end rules: orphans, missing frame ends, the timeout,
       frame ends in the cycle of a header, frame ends held for their
       decision, lost headers, overruns and late decisions, one frame end
       in six with a failed FCS (closes, ``fe_fcs_o`` pulses, orphans),
       with both outputs stalled at random; every charge and count sent
       once and less than 256 cycles after its later event. Then 20,000
       cycles of the worst case for the spill registers: the port with
       the shortest ``min(D, R)`` takes each entry again as soon as it is
       free and gets its decision in the last slot
       before due, the other ports end their decided frames in the cycle
       before that decision, and the outputs are refused as long as the
       policer's and the counters' bounds allow. Every send must arrive
       within ``min(D, R)`` - 1 cycles, and the run must move sends into a
       spill register. Then 20,000 cycles of late closes under the same
       refusals: every port gets its decisions at its lookup rate, late
       ones first and half of its frames decided late, and at every burst
       each port either sends short frames spread over its release delay
       or holds one frame open to end with the other ports. Every close
       must arrive once and within ``min(D, R)`` - 1 cycles, some port
       must get late decisions exactly ``R`` apart, and in the large build
       two late closes must wait at once. The same model checks the end
       verdicts. Every paired frame end gets one pulse ``f + D`` after it,
       and a discard only when the stages ran and its byte count is above
       the filter's ``max_sdu``. Discards are seen on frame ends with a
       failed FCS, on decisions that come after their frame end and on one
       that comes in the cycle before its verdict. The runs fill the
       verdict queue of every port, set blocked
       flags from several ports in one cycle, and send every meter charge,
       meter close and SDU count once under the same refusals
   * - ``rule_counters``
     - ``wg_rule_counters``
     - 40,000 cycles of CAN and Ethernet updates, with back-to-back updates
       of one rule, and random table 8 commands, a read matching a value
       the counter held during the read; then a read of every counter, an
       uncorrectable word met by a read and by an update, a corrected
       word, and scrub finding both kinds
   * - ``release``
     - ``wg_release``
     - exact due cycle, results before and at due, overrun descriptor of
       the due cycle's epoch, stale handles discarded and flagged as not
       stored, lost headers at a full queue, where an entry counts as taken
       through its due cycle. A directed case on port 0 fills the queue with
       four headers, then a fifth in the first one's due cycle must be lost
       and a sixth in the cycle after must take the freed entry
   * - ``hash_table``
     - ``wg_hash_table``
     - lookups in both views against a view model, the insert cases,
       delete, find, SYNC, slot reads, ``ST_FULL``, ECC events of lookups
       and scrub, uncorrectable words kept through scrub and SYNC, stash
       bits flipped through a force on its flops (a single-bit error
       corrected, counted and written back by scrub, a double-bit error
       seen by lookups, reads, inserts and finds, kept through scrub and
       SYNC and then repaired), ``TBL_REPAIR`` with its poison mark through scrub, SYNC and
       a flip, with shadow-view checksum walks (against the CRC-32 of
       ``wg_ref_pkg``) that cover the repaired entry before the flip and
       report the mark after it, uncorrectable-word reports of scrub, SYNC, reads and the
       stash (every report names a slot made uncorrectable), small and
       large builds
   * - ``hash_cuckoo``
     - ``wg_hash_table`` kick paths
     - inserts that need kicks, a path that revisits a slot, an
       uncorrectable word on a path (reported by the kick search), reset
       during moves, a full table;
       lookups checked during every move, with lookups of the moved key
       read in each state of a move (both copies stored between the
       write of the new place and the clear of the old one) and lookups
       of stash keys beside moves
   * - ``hash_full``
     - ``wg_hash_table`` full views
     - three disjoint policies of 2B random keys each (B buckets a way) in
       the five hashed tables of the small build and in the IPv6 label and
       CAN route tables of the large build, and three policies of the
       specification's rated entry count in the stream identity table of
       both builds. Each policy is inserted into the shadow view under
       lookups, the second beside the active first and the third after a
       flip and the deletion of the first. Every insert must answer
       ``ST_OK``, every key is looked up in both views and must hit with its
       result exactly in its own policy's view, a read of every slot must
       match the view model, and the shadow's checksum walk is checked
       before each flip. At this load no insert went to the stash or
       searched for a kick path (``make test``, seeds 1 to 3)
   * - ``acl_scan``, ``acl_scan_large``
     - ``wg_acl_scan``
     - lowest-index match, boot image, uncorrectable rows before, at and
       after the winner, scrub, SYNC, write protection, repair of the
       shadow bank and refusal of the active one, writes during scans,
       flips, uncorrectable-word events of scrub and SYNC (small build;
       the large build runs one short pass)
   * - ``trie``, ``trie_large``
     - ``wg_trie``
     - walks against a Python longest-prefix match on random, vehicle and
       worst-case capacity sets, faults on a clear bit, write protection,
       uncorrectable words in lookups and commands; repairs of a result,
       an entry and a node under lookups of both views before and after
       the flip, a refused repair of a good active word, marks ended by a
       later shadow write and by SYNC, and the events of reads, writes,
       SYNC and scrub but none of lookups (``trie_large`` runs the
       capacity set of the large build)
   * - ``walk_tables``
     - ``wg_acl_scan``, ``wg_hash_table``, ``wg_trie``
     - arm-walk checksums of the ACL, the IPv4 label table and the trie
       against zlib values from a case file, two walks in a row equal, one
       wrong result index in a shadow trie entry giving zlib's checksum of
       the wrong image, and double errors in a shadow trie node and a
       shadow ACL row, each reported by the walk and by one event that
       names the word
   * - ``log_rec``
     - ``wg_log_rec``
     - large, small and formal builds side by side against a cycle model of
       the log rules: record fields of every cause (a stream record only
       for a stream drop whose filter asks for one), event-cycle times,
       decisions first and the round-robin order of the other sources,
       events of many ports in one cycle, an event meeting a pending one,
       a full FIFO, ``ENABLE`` toggling
   * - ``log_master``
     - ``wg_log_master``, ``wg_host_log``
     - against a memory model with random backpressure on AW and W and
       random response delay: burst form, address and content of every
       record, the head and tail handshake of software, ring full at
       ``LOG_SIZE - 1`` records, 16 records kept at a full FIFO, a beat in
       every cycle of a ready slave, an error response with four writes
       outstanding (head kept, 4 drops, ``BUSERR``, resume at the head),
       reset with bursts outstanding, ``LOG_STATUS`` and ``LOG_OVF``
   * - ``policer``, ``policer_large``
     - ``wg_policer``
     - every outcome and host state read against a token-bucket model
       applied in the policer's issue order, with each operation's time
       checked (the check's of t0 + 36, a charge's less than 256 cycles
       after it was taken);
       boot image, commands and their status, walk checksum against a
       bitwise CRC-32, SYNC over an uncorrectable word, checks and frame
       ends of one policer a cycle apart and while one waits, sweeps
       meeting them, a 26-charge burst, tokens within a byte of the burst,
       timebase steps over the elapsed-time cap, across 2^32 ns and
       backward, state words flipped while idle and with a check and a
       charge in flight, single-bit flips, uncorrectable configuration
       words in checks, charges, host reads and scrub, reservations back
       to 0 once every frame has ended (small build, four seeds; the large
       build on one seed)
   * - ``policer_accuracy_plus``, ``policer_accuracy_minus``
     - ``wg_policer``
     - eight policers (1, 10, 100 and 1,000 Mb/s, each with 64-byte and
       1,518-byte frames offered above the rate) over a full 1 ms window of
       400,000 cycles, with the timebase increment trimmed by +100 and
       -100 ppm; every outcome also checked against the model
   * - ``stream_stage``
     - ``wg_stream_stage``
     - large, small and formal builds side by side against a model of
       identification and the stages (seeds 1 to 3). The key, the filter
       and gate reads, the meter check and commit, the counts and the
       outcome are compared in their cycles. Every run must reach CAN
       frames, methods none and off, null and source keys, a miss, an
       uncorrectable identity word, a filter index past the build's count,
       an uncorrectable filter configuration, a wildcard and a mismatching
       priority spec, gate and meter indices past the counts, a denied
       action, an uncorrectable word of an earlier table, a blocked filter,
       gates closed by the flag, the schedule and the restart state, a flag
       set by a schedule close, an internal priority value, committed meter
       checks of each color, yellow frames dropped and passed, an
       uncorrectable meter configuration, a reservation of ``MAX_FRAME``
       and a test lookup through the stages
   * - ``stream_filter``
     - ``wg_stream_filter``
     - commands, lookups, walks, flags, counters and ECC against a model of
       both banks and of the six counters of every filter (seeds 1 to 3).
       Directed cases cover the boot image and its walk, writes that reach
       the shadow bank only, SYNC, a fill cut by a flip, a walk started
       again in mid-pass, corrected and uncorrectable configuration words
       met by lookups, commands, SYNC, scrub and a repair, updates of one
       filter in neighbouring cycles, clears raced by updates, the wrap at
       2^64, uncorrectable counter words zeroed and flagged ``invalid``,
       both RAMs reporting in one cycle, and blocked flags set by several
       ports at once and cleared by a flip, with a set in the clear cycle.
       Random traffic, flags and commands of every target follow
   * - ``stream_gate``, ``stream_gate_large``
     - ``wg_stream_gate``
     - every record read against the ideal schedule of the specification,
       with completion times at and near the schedule edges and across a
       wrap of the low time word, under steps and adjusts of the timebase.
       Each record restart must follow a touch and end within the restart
       bound. Directed cases cover values refused with ``ST_BAD_VALUE``,
       writes to the shadow bank only, a list length past the written
       entries, single-bit errors corrected and scrubbed, uncorrectable
       configuration and list words reported by reads, walks and scrub
       while the record stays restarting, SYNC over an uncorrectable active
       word, a fill cut by an epoch change with ``ST_PROTECT``, base times
       close to 2^64, the sticky flags with the first index past the gates
       and the divider against the remainder operator. The small build runs
       on seeds 1 to 3, the large build on seeds 1 and 2 for the restart
       time of 64 records
   * - ``flow_meter``, ``flow_meter_large``
     - ``wg_flow_meter``
     - every check, charge, sweep and host access against a two-bucket
       model in the meter's issue order (small build on seeds 1 to 4, large
       build on seeds 1 and 2). The runs cover the boot image, fills,
       repairs, a fill cut by a flip, walks and SYNC, random traffic on hot
       meters with every color, mark-all-red set only by committed checks
       and cleared by a flip into a view with ``clear_at_act`` (a mark in
       the clear cycle lands after it), uncorrectable and corrected state
       words at rest and in flight, uncorrectable configuration words met
       by checks, charges, host reads and scrub, indices past the build's
       count, tokens within a byte of the caps, an excess bucket above a
       smaller cap after a flip, steps past the elapsed-time cap, across
       2^32 ns and backward, a charge burst of every port and a charge
       offered in every cycle
   * - ``flow_meter_accuracy_plus``, ``flow_meter_accuracy_minus``
     - ``wg_flow_meter``
     - two 1 ms windows with the timebase increment trimmed by +100 and
       -100 ppm. Eight meters of 1, 10, 100 and 1,000 Mb/s with 64-byte and
       1,518-byte frames admit green frames through the committed bucket
       alone, then eight color-aware meters admit frames with DEI set
       through the excess bucket alone. Each must admit within 0.1% of rate
       times time plus burst or within one maximum frame, and every
       outcome is also checked against the model
   * - ``host_regs``, ``host_regs_large``
     - ``wg_host_regs``
     - the register file with models of every table port and of the epoch
       controller, against the register map of the specification (small
       build on seeds 1 to 3, large build on seeds 1 and 2). Every address
       of the build is read and written, with address and data skewed by up
       to three cycles, together with the gaps and the words just past each
       group (flag words past the build's filters and meters included).
       The flag registers and ``STREAM_STATUS`` follow their inputs and
       refuse writes, ``STREAM_METHOD`` is refused while locked and held in
       DRAIN, SYNC reaches all thirteen tables, and the walk compares
       thirteen checksums with the globals image and latches the mismatch
       mask. An uncorrectable word read by a stream table's walk, the table
       commands listed and refused for the stream tables, configuration
       commands refused while locked and held in DRAIN beside counter and
       meter state commands that are served, the test lookup image, the
       interrupts and the ECC counters are checked as well. An insert of
       label 0 into each label table, with and without result bits above
       the label, gets ``ST_BAD_INDEX`` with OKAY, ``IRQ_CMD_DONE`` and zero
       response words and reaches no table, while a non-zero label, a zero
       result in tables 4, 5 and 9 and other label table ops with label 0
       reach their table. Under the lock such an insert gets ``ST_LOCKED``,
       and in DRAIN it waits like any other insert
   * - ``fv_calendar``, ``fv_release``, ``fv_epoch_ctrl``, ``fv_acl_scan``,
       ``fv_log_master``, ``fv_log_rec``, ``fv_rule_counters``,
       ``fv_filter_view``, ``fv_gate_view``, ``fv_meter_view``,
       ``fv_gate_pick``, ``fv_gate_divider``
     - proof harnesses in ``formal/``
     - random stimulus within each harness's environment, with the
       harness's properties run as concurrent assertions, and a run fails
       if one of the harness's cover events never occurs (``fv_release``
       watches one Ethernet and one CAN port)

``hash_table``, ``hash_cuckoo`` and ``hash_full`` share one environment,
``dv/hash/hash_env.sv``, with one view model, host and lookup drivers and
checker. Its ``KickCases`` and ``FullCases`` parameters select the
kick-path cases (``hash_env_kick.svh``), the two disjoint rated policies
(``hash_env_full.svh``) or the table cases (``hash_env_table.svh``). A
rated policy holds two keys a bucket unless ``RatedSet`` gives its size,
as it does for the stream identity table, whose rating is set apart from
its bucket count.

Every unit bench that sends table commands does so through one driver,
``dv/common/wg_tbl_host.sv``, connected to the unit's command port. It
holds these tasks:

* ``send`` offers a command at a falling edge, withdraws it at the falling
  edge after the one that saw ``cmd_ready_o``, and returns the response.
  The bench gives the timeout in cycles, and a timeout fails the test.
* ``issue`` and ``await_response`` are the two halves of ``send``, for a
  case that acts while the command runs (the reset in mid-search of
  ``hash_cuckoo``).
* ``offer`` serves a bench that sets its inputs after each rising edge
  (``rule_counters``). The command stays on the port until the edge that
  takes it.
* ``make_cmd`` builds a command from its operation, target, view and
  index, and ``withdraw`` drops the port for a reset of the unit.

The driver writes the port with nonblocking assignments, so the benches
count accepted commands and responses at the rising edge. The policer, ACL
scan, trie, rule-counter and walk-tables benches and the hashed-table
environment use it, and ``walk_tables`` has one driver for each of its
three units. Note that the simulator seeds each process of a module in
order of declaration, so a process added to a bench changes the draws of
every process declared after it.

The other code the unit benches have in common is left in each bench. A
clock is one line, and the fault injection, the models and the
scoreboards differ with each unit's RAMs and rules.

Top-level tests
---------------

Most top-level tests share one harness (``dv/top``) on ``wg_top``. It holds
Ethernet MAC models that replay scapy frames at minimum gap, CAN models, a
host model that runs the real update sequence over AXI4-Lite, and a
queue-manager model. That model checks the content and cycle of every
descriptor against the reference model under the epoch active at the
header's dispatch boundary, and fails on a header without a descriptor. It
holds a release entry through the cycle in which its descriptor leaves, so
a header that completes in that cycle with the other three entries taken
is lost. A late key stays in its key queue until its dispatch, also after
its overrun descriptor has left. At
the end, most scenarios read ``KEYQ_OVF``, ``OVERRUN`` and ``LOST`` of every
port and compare them with the counts the harness expects. The memory model
is an AXI4 slave for the log ring. It takes addresses and data with random
backpressure, answers after a random latency, can answer SLVERR to a chosen
write and fails on a protocol fault of the master (a ``valid`` or payload
changed before ``ready``, a burst other than two 16-byte INCR beats with
every ``wstrb`` set, ``wlast`` misplaced, more than four writes outstanding,
activity while the ports are closed). Whenever a scenario enables the log,
the harness predicts one record per logged decision, overrun and lost header
from the descriptors it checks, with the time of the event cycle, and
compares every record answered OKAY with the prediction and its ring slot
with the model's head. At the end of each phase and of the test it waits
until the log is idle and requires every predicted record to be written or
counted in ``LOG_OVF``. Every interrupt line is checked in every cycle
against the enable register, and every read of ``IRQ_STATUS`` or
``IRQ_PENDING`` against ``irq_o`` of the same cycle. ``top_smoke`` has a
testbench of its own, which also runs on the netlist. ``walk_top``, the
counterexample tests below and ``top_drain_command`` are scenarios of the
harness (``dv/top/wg_scen_arm.svh``) that drive no port traffic, run on the
small build only and skip the end-of-test decision count.

Every harness test runs one of two testbenches, ``tb_top_small`` and
``tb_top_large`` in ``dv/top``, which differ only in the build. The test's
folder names the testbench in ``top``, reads the file list
``dv/top/tb_top_<build>.f`` from its ``files.f``, and selects the scenario
and its traffic with the plusargs in ``plusargs``. The tests of one build
therefore share one compiled model, and under Verilator the runner builds
each model once, for ``vtest`` and ``coverage`` alike. The settings are:

.. list-table::
   :header-rows: 1

   * - plusarg
     - default
     - meaning
   * - ``+scenario=``
     - ``e2e``
     - scenario by its name in ``wg_tb_pkg`` (``all_ports``, ``log_ue``,
       ``reset_corner``) or by number; an unknown name fails the test
   * - ``+traffic_cycles=``
     - 60000
     - cycles of traffic in the scenario's main phase
   * - ``+can_gap=``
     - 18800
     - cycles between two records of a CAN port, plus 0 to 63
   * - ``+eth_ports=``
     - ``ffffffff``
     - Ethernet ports that send, a hexadecimal mask
   * - ``+can_ports=``
     - ``ffffffff``
     - CAN ports that send, a hexadecimal mask
   * - ``+minimum_only=``
     - 0
     - 1 sends minimum-size frames only
   * - ``+watchdog=``
     - 400000
     - cycle limit of the run
   * - ``+log_on=``
     - 0
     - 1 logs every scenario into a ring that is never read
   * - ``+arm_lead=``
     - 42000
     - cycles from an arm to its activation time

The harness and the directed tests drive the host port through one host
model, ``dv/top/wg_axil_host.svh``, with writes, reads, expected reads,
table commands and posted writes whose responses queue in order. Policies
are written through the tasks of ``dv/top/wg_policy_setup.svh`` (globals,
ACL rules and fills, hashed inserts and deletes, trie words), which the
harness pairs with its model updates. The counterexample tests number a
cycle by its closing edge, as their windows around the flip assume, and set
``host_stamp_offset`` so that the host model stamps accepts the same way.

The harness also follows every Ethernet frame from its header to its frame
end with the open-header flag of its port, so it knows which frame each
frame end pairs with, which frames close without one, which close on a
failed FCS, and the ``FE_ORPHAN``, ``FE_MISSING`` and ``FE_FCS`` counts. A
frame end with ``fcs_ok`` low that pairs with a header, lost and overrun
headers included, is counted in ``FE_FCS`` and turns the frame's charge
into a close, which releases the reservation and changes neither the
tokens nor the rule counter. A policer model
(``dv/model/wg_ref_police_pkg.sv``) judges the admission of every policed
decision. Its check refills with ``time(t0 + 36)`` from the harness's
calendar and timebase models. A charge or close may be applied in any of
the 256 cycles from the later of its frame end and its decision, so the
model keeps a low and a high bound of the tokens, which differ only when
the bucket fills in between. For each check the model takes every charge
whose later event came 256 cycles or more before the check as applied, and
every charge whose later event comes after the check as not applied. The
charges in between are tried in every order, and where the orders disagree
either admission is accepted and the state follows the one seen. Where the
bounds alone leave a check open and no charge is near it, the decision
seen also moves the bound on its side to the reservation (an admit raises
the low bound above it, an exceed lowers the high bound to it), which
keeps the bounds from parting for good after a full bucket. A check is
also left free when a host repair of its policer lies within 64 cycles,
where the reserved bytes are held as bounds as well, and after a flip
between views whose configurations differ, until the policer is repaired.
The check of a late lookup is never seen, so only the high bound holds its
reservation until the due cycle releases it. Every other check must match
exactly, and a decision that names a policer beyond the pool must not be
policed. The model takes operations on one policer to apply with
non-decreasing times, so a last update never moves backward. At the end of
every harness test, every rule counter is read with ``TBL_READ`` on table
8, and ``FE_ORPHAN``, ``FE_MISSING``, ``FE_FCS``, the reserved bytes and the
tokens of every policer that was used are compared with the model. The
stored tokens belong to the stored last update, to which the model's bounds
are refilled first.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - checks
   * - ``top_smoke``
     - small
     - directed: an ID read and a write taken in the open cycle, refused
       accesses, the boot drop, test lookups in both views, arm and flip, the locked shadow, a refused
       write to an active trie node, then every descriptor field and cycle
       in the new view and a SYNC
   * - ``top_e2e``
     - small
     - one 1G port and one CAN port end to end
   * - ``top_all_ports``
     - large
     - minimum-size frames on every port with random shadow writes running
   * - ``top_flip_sweep``
     - small
     - sixteen activations under traffic, one at each cycle position of a
       slot, never early and at most 16 cycles late
   * - ``top_protect``
     - small
     - writes that would touch the active view or the locked shadow are
       refused and leave the tables unchanged; SLVERR on an unmapped
       address, a read-only register and a policer state write
   * - ``top_random_init``
     - small
     - ``wg_top`` started in a random state, and every decision before the
       first activation is the boot drop
   * - ``top_reset``
     - small
     - reset in mid-traffic, then in WALK with a snoop half taken and CAN
       headers in flight, then with a trie fill running (``BUSY`` read
       first, no write response after the reset), then in DRAIN with a
       global write held (never performed), then with SYNC running; after
       each reset a snoop
       beat on every Ethernet port, a record on every CAN port and an
       AXI4-Lite read and write held through initialization are all taken
       in the open cycle, the epoch, command and walk registers read their
       reset values, trie and ACL words read the boot image, and a test
       lookup sees the default action written in the open cycle; a last
       reset lands, with maximum and minimum frames started on the Ethernet
       ports, once a reservation, an Ethernet check, a CAN lookup and a log
       write are all in flight, while frame
       ends are offered on every port through reset and initialization
       (those of odd ports with a failed FCS);
       then every policer's state and both views of its configuration, every
       rule counter, ``FE_ORPHAN``, ``FE_MISSING``, ``LOG_HEAD``,
       ``LOG_OVF``, ``LOG_STATUS`` and ``LOG_CTRL`` read 0, and policed
       traffic after the reset is checked against the model, log included.
       After each of the six resets every event counter is read back:
       ``FE_FCS``, ``FE_ORPHAN``, ``FE_MISSING``, ``KEYQ_OVF``, ``OVERRUN``
       and ``LOST`` against the model's counts, which restart at 0, and
       ``ECC_CORR`` and ``ECC_UNCORR`` against 0, as no error is injected
   * - ``top_overrun``
     - small
     - bursts on one port that overflow its key queue and release queue;
       overrun descriptors with the safe action, dropped keys and lost
       headers all seen and counted
   * - ``top_release_queue``, ``top_release_queue_large``
     - small, large
     - one-beat headers without frame ends
       (``dv/tests/cases/top_runt_frames.txt``, built with scapy), which
       can complete in every cycle. On port 0, headers in ``c`` to
       ``c + 3`` take the four release entries, and a fifth in ``c + D``,
       the cycle in which the first descriptor leaves, must be lost. It
       gets no descriptor, ``LOST[0]`` reads it back,
       ``irq_o[IRQ_DEC_FAULT]`` is low in ``c + D - 1`` and high in
       ``c + D + 1``, and its lost record is written. Port 1 repeats the
       case with a late second lookup and a sixth header in ``c + D + 1``,
       which takes the entry that the first descriptor left. Then each
       Ethernet port in turn takes 80 headers in bursts of three to six,
       each burst near the cycle in which the first descriptor of the one
       before leaves. The test fails if a port never loses a header in such
       a cycle
   * - ``top_label_zero``
     - small
     - in each view in turn, inserts of label 0 into tables 1 to 3 (absent
       keys, non-zero result bits above the label, a stored key) must
       answer ``ST_BAD_INDEX`` with OKAY and change nothing, which finds in
       the shadow view confirm. A non-zero label under higher result bits
       is stored without them. The arm then uses the model's checksums and
       must activate
   * - ``top_host``
     - small
     - 40 host test lookups in both views, then ``ADJUST`` and ``INCR``
       writes with ``TIME`` read back to back around each, and a flip at
       the new time
   * - ``top_ecc``
     - small
     - a single-bit error in a label word with scrub off, read by one test
       lookup: the decision keeps the stored label, ``ECC_CORR`` counts
       once and ``ECC_UNCORR`` stays 0
   * - ``top_all_ports_act``, ``top_all_ports_act_small``
     - large, small
     - minimum-size frames on every port, scrub on, shadow writes between
       arms and non-shadow host writes through every arm and flip; three
       activations with the time on a boundary, mid-slot (armed with the
       minimum lead of the epoch sequence) and at phase 15, each followed
       through ``EPOCH_STATE`` and ``FLIP_TIME``; the arm walk's length from
       the accept of ARM to the first read of ARMED is printed
   * - ``top_step``
     - small
     - while armed, a step backward (the flip waits for the time to come
       again), a step forward to the activation time or past it (the flip
       at the next boundary), a step to one nanosecond short of it and an
       ``ADJUST`` backward then forward past it, each
       at the first boundary with ``time(b) >= ACT_TIME`` by the stepped
       timebase and at most 16 cycles after the time is reached; a step
       past the time in WALK rejects the arm as late with
       ``IRQ_ARM_REJECT``; an arm for a time already passed is rejected as
       late at once, and SYNC in WALK and ARMED gets SLVERR; a DISARM
       accepted two cycles before the boundary
       disarms, and one accepted in the cycle of the flip decision lets the
       flip and DRAIN go on; a test lookup of the old view started three
       cycles before the last flip decides in that view
   * - ``top_regs``
     - small
     - every row of the register tables: reset value, RO writes refused,
       RW read back, WO reads 0, WC cleared, W1C and ``IRQ_PENDING`` with
       ``irq_o``; unmapped rows, per-port rows past the last port and
       unaligned addresses refused with SLVERR and read data 0; the
       ``LOG_SIZE`` and ``LOG_TAIL`` SLVERR rules; low words held and high
       words committing for ``ACT_TIME``, ``ROUTER_MAC``, ``LOG_BASE``,
       ``INCR``, ``STEP`` and ``TIMER_CMP``; ``TIME`` read across a carry
       with the high word read late; a read and a write of ``MAX_FRAME``,
       ``EXP_CRC[3]`` and ``KEYQ_OVF[0]`` accepted in one cycle; counters
       cleared after bursts; refused commands without ``IRQ_CMD_DONE``
   * - ``top_ecc_winner``
     - small
     - under traffic, ACL words of the active bank made uncorrectable one at
       a time: a row after every winner (ignored), the winner's action word
       and another winner's row (safe action with the winner's index), a
       row before the winner (safe hit at that row); every descriptor and
       directed test lookups against the model, ``TBL_READ`` of each bad
       word answers ``ST_UE``, scrub counts ``ECC_UNCORR[0]``
   * - ``top_repair``
     - small
     - after a SYNC, the active view's IPv4 trie root node, a label word and
       a busy ACL row made uncorrectable under traffic; repairs of active
       content refused (ACL bank of the active view, a good trie entry with
       new content, a good label word); repairs into the shadow answered
       ``ST_OK`` with the repaired label's poison bits read back; shadow
       lookups see the repair and active ones stay safe; the arm walk
       covers the repaired words, no safe decision after the flip, and a
       second SYNC clears the old view's marks
   * - ``top_cuckoo_flip``
     - small
     - label keys built so that one insert needs a two-kick chain through
       entries of both views; the insert is written two cycles after a flip,
       held in DRAIN and performed after it while frames that carry the
       moved keys are looked up in the active view; the chain is read back
       from the buckets and every key is looked up in both views
   * - ``top_log``
     - small
     - minimum-size frames on every port with deny-with-log rules and
       random backpressure; every record's content, time and ring slot;
       ring wrap with software freeing the ring; overrun and lost records
       from bursts on one port and on every Ethernet port at once; ring
       full and FIFO full with exact ``LOG_OVF`` and its clear; a DECERR,
       and a SLVERR with four writes outstanding, each with ``ENABLE``,
       ``BUSERR``, the dropped writes and resume;
       ``ENABLE`` cleared and set in mid-traffic; reset with four writes
       outstanding, then a snoop beat, a CAN record and an AXI4-Lite read
       taken in the open cycle, ``bready`` high from the open cycle and the
       log registers at their reset values
   * - ``top_irq``
     - small
     - each of the ten causes raised by its own source (timer compare, a
       table read, a flip, a bad checksum, a burst, overrun and lost
       records, a full ring of two, SLVERR, a single-bit and a double-bit
       flip found by scrub) with only its own line enabled; masked, enabled
       again, kept against a clear of the other bits, cleared by W1C, and
       kept set by a clear that meets its level condition (``IRQ_TIMER``,
       ``IRQ_LOG_PEND``)
   * - ``top_log_ue``
     - small
     - a single-bit and a double-bit error in MAC label words found by
       scrub: no record for the corrected word, at least one record of
       cause 6 with table id 1 for the uncorrectable one (target and index
       not checked)
   * - ``top_policer_accuracy``
     - small
     - two windows of 1 ms (400,000 cycles) of traffic each. With ``INCR``
       trimmed by +100 ppm, port 0 feeds a 500 Mb/s policer, port 1 feeds
       100 Mb/s with its IPv6 frames, 1 Mb/s with its IPv4 frames and
       10 Mb/s with the others, and ports 2 and 3 share 1 Gb/s. After a
       flip to the other view and ``INCR`` trimmed by -100 ppm, port 0
       feeds 1 Mb/s, port 1 10 Mb/s and ports 2 and 3 share 1 Gb/s. The
       bytes admitted by checks inside each window
       are compared with the rate times the window's timebase time plus the
       bucket at its start, within 0.1% or the largest frame of the
       traffic, and the state of the first window's policers with the model
       before the flip
   * - ``top_policer_shared``
     - small
     - one 400 Mb/s policer with a 1,600-byte burst for every Ethernet
       port, 120 rounds of frames started on all ports in one cycle, every
       fourth with a full bucket and the largest frame on every port;
       admitted bytes against rate times time plus burst plus one maximum
       frame
   * - ``top_policer_rmw``
     - small
     - the frame end of a port 0 frame swept from 80 cycles before to 80
       cycles after the policer check of a port 1 frame on the same
       policer, one offset per cycle, then the rule counters
   * - ``top_frame_end``
     - small
     - a dropped frame end, a repeated one, a frame end in the cycle of the
       next header, a port that goes quiet with its reservation open until
       ``HDR_TIMEOUT`` closes it, frame ends one cycle before, in and after
       the timeout's cycle, the timeout turned off, a timeout written below
       the age of an open header, the reservation of a frame without a
       length hint after a ``MAX_FRAME`` write, frame ends during reset and
       initialization, and orphans after the open cycle. Then frame ends
       with a failed FCS: on an admitted frame (reservation back within 256
       cycles, tokens and rule counter as the model's), on a fast frame with
       ``FE_FCS`` read between its frame end and its decision, on an orphan,
       in the cycle of the next header, in the cycle of the timeout, on
       every port in one cycle (``FE_FCS`` read back), again on every port
       with a clear of ``FE_FCS`` accepted one cycle before and in the cycle
       of the frame ends (the count left is that of the frame ends from the
       clear's cycle on), on the lost and overrun headers of port 0
       bursts, and on 30% of the frame ends of minimum-size traffic on every
       port
   * - ``top_fcs_timing``
     - small
     - failed frame ends on every port in one cycle under the default
       policy, six times: with a clear of ``FE_FCS`` accepted one cycle
       before, in and after their cycle, and with a read of ``FE_FCS``
       accepted one cycle before, in and after it. A clear accepted in
       their cycle or before keeps them, and only the read accepted after
       their cycle shows them
   * - ``top_charge_window``, ``top_charge_window_large``
     - small, large
     - 24 rounds in which every Ethernet port ends an admitted 462-byte
       IPv4 frame in one cycle, after its decision, on a policer of its
       own. Minimum-size frames of other kinds on every port and a CAN
       record for every CAN slot put a policed lookup in every traffic slot
       that can hold one in the 256 cycles after the frame ends, the rule
       counters take a count from every port, and the host reads policer
       state back to back. Each measured bucket is full before its charge,
       so its stored tokens and last update give the cycle of the charge
       even when a sweep step followed it. That cycle must lie 0 to 255
       cycles after the later of the frame end and the decision
   * - ``top_ecc_rmw``
     - small
     - rule counters preset by ``TBL_FILL`` and ``TBL_WRITE`` with the
       ``invalid`` bit set in the image (a write clears it), then two
       flipped bits in a policer state word with frames in flight
       (reservations back to 0 once they end), in a rule counter word
       (zeroed, flagged ``invalid`` and then counted), and in a policer
       configuration word of the active view (safe decisions). A second
       state word is injected at rest and read by the host, and the
       counter word is read by the host once injected (``ST_UE``, zeroed
       and ``invalid``). Each of these three must make at least one log
       record of cause 6 with its table, target and index
   * - ``top_walk_entry``
     - small
     - a policy with trie routes active, the next one programmed into the
       shadow and one of its trie entries written with a wrong child
       pointer or result index; the arm with ``EXP_CRC`` from the model's
       correct image is rejected with reason checksum, mask 0x040,
       ``IRQ_ARM_REJECT`` and ``WALK_CRC[6]`` equal to the model's checksum
       of the wrong image, and the old epoch stays past the activation
       time while traffic and test lookups follow the old view; the entry
       is restored and the next arm flips to the new view
   * - ``top_meet``
     - small
     - rows of the table of requests that meet, each through the ports
       and with its coincidence counted (the test fails if one is never
       hit): an orphan frame end on a quiet port against a clear of
       ``FE_ORPHAN[0]`` swept over seven offsets (the counter reads 1 when
       the clear takes effect with the count); a test lookup's
       ``IRQ_CMD_DONE`` against its W1C swept over six offsets on
       ``irq_o``; a ``TBL_WRITE`` of rule counter 0 swept against the
       count of a frame that hits rule 0, first every 16 cycles, then
       cycle by cycle where the order changes (the counter equals one of
       the two orders); ``LOG_TAIL`` written one cycle before, in and after
       the cycle of a held log response, with the record taken in the next
       cycle written or dropped by the tail of that cycle; an idle walk
       timed cycle by cycle with scrub off, then ``ACT_TIME`` set to the
       time of the cycle before, of and after the first ARMED cycle
       (rejected as late, rejected as late, activated)
   * - ``walk_top``
     - small
     - arms through the host port with two label results swapped, one ACL
       bit wrong, the activation time reached during the walk and an
       uncorrectable ACL word, each rejected with its reason; a matching
       image armed with ``WALK_CRC`` equal to zlib, refused writes while
       armed, then the flip

The policer model judged the checks of the policer tests as follows on
seeds 1 to 3 (``make test``). A check judged either way is one whose
admission the specification leaves open, because a charge within 256 cycles
of it may apply before or after it, or because the bucket filled while a
charge could still apply. ``top_all_ports``, whose random rules police
through eight policers, judged 271 of 279, 704 of 726 and 1,440 of 1,462
checks exactly. The harness tests that police no traffic of their own
(``top_e2e``, ``top_all_ports_act_small``) judged at most six checks, all
exactly.

.. list-table::
   :header-rows: 1

   * - test
     - checks judged
     - exactly
     - either way
   * - ``top_policer_accuracy``
     - 7,426, 7,495, 7,414
     - 7,297, 7,346, 7,240
     - 129, 149, 174
   * - ``top_policer_shared``
     - 480, 480, 480
     - 459, 458, 460
     - 21, 22, 20
   * - ``top_policer_rmw``
     - 322, 322, 322
     - 317, 313, 319
     - 5, 9, 3
   * - ``top_frame_end``
     - 553, 528, 560
     - 521, 510, 544
     - 32, 18, 16
   * - ``top_ecc_rmw``
     - 303, 290, 293
     - 289, 265, 270
     - 14, 25, 23
   * - ``top_charge_window``
     - 338, 343, 340
     - all
     - 0
   * - ``top_charge_window_large``
     - 604, 603, 601
     - all
     - 0

Other cases are checked as follows, or are planned:

* A late arm is checked in ``epoch_ctrl`` and ``walk_top``, a walk over
  swapped label results in ``walk_top``, and the trie checksum in
  ``walk_tables`` and ``walk_top``. A walk with one wrong trie entry is
  checked in ``walk_tables``, and through the host port in
  ``top_walk_entry``.
* ``top_meet`` reads "in one cycle" at the registers. A write accepted in
  cycle ``w`` takes effect in ``w + 1``, and an event takes effect in the
  first cycle in which a read or ``irq_o`` shows it, measured by the test
  without the clear. The two meet when both take effect in one cycle. For
  ``FE_ORPHAN`` this is also the clear accepted in the cycle of the frame
  end, because the count shows one cycle later. The rule-counter row has no
  visible update cycle, so the sweep only shows that it crossed the cycle
  where the order changes. The late compare is timed on an idle walk with
  scrub off, whose length repeats to the cycle.
* ``FE_FCS`` is timed by the specification's words, not by measurement as
  in ``top_meet``. The harness's model counts a failed frame end of cycle
  ``c`` after that cycle, so a read accepted in ``c`` returns the count
  without it and a read accepted in ``c + 1`` or later shows it. A clear
  accepted in ``w`` leaves the failed frame ends of ``w``. The model keeps
  the count of each cycle in which it changed for the last 10,000 cycles,
  and a read is compared with the count before its accept cycle.
* Host test lookups are checked in ``top_host``, ``top_smoke`` and
  ``cex_drain_hold``. SLVERR is checked in ``top_protect`` and
  ``top_smoke``.
* Steps and adjusts while armed are also checked at unit level in
  ``epoch_ctrl``, lookups during every move in ``hash_cuckoo``, and
  uncorrectable rows around the winner in ``acl_scan``.
* The background sweep of the policers cannot be steered from the ports, so
  ``top_policer_rmw`` meets it only by chance. The model does not depend on
  the sweep, because refills at any times in between add up to the same
  tokens.
* The policer unit itself is checked by ``policer`` and the two accuracy
  tests ``policer_accuracy_plus`` and ``policer_accuracy_minus``.
* The charge window tests cannot steer the sweep and the host accesses to
  the cycles that make the policer refuse a charge for longest, so the
  delays they measure stay far below the design's own bound of 175 cycles
  (small) and 191 cycles (large). On seeds 1 to 3 the longest delay from
  the later event to the charge was 13 cycles in ``top_charge_window`` and
  30 cycles in ``top_charge_window_large``, over 96 and 240 charges per
  seed. A port's lookup cannot fill its first slot after the frame ends,
  because its next header completes only after its frame end, so 222 to
  226 of the 240 traffic slots of the small build's windows and 335 to 339
  of the 360 of the large build's held a policed lookup.
* With ``+log_on=1`` a scenario logs into a ring of 65536
  records that it never reads, and the end-of-test balance applies. Most
  harness tests set it. ``top_policer_shared`` does not, because its final
  log check would run past its watchdog, nor does ``top_regs``, which reads
  the log registers at their reset values. ``top_ecc_winner`` and
  ``top_repair`` do not either, because their uncorrectable ACL words make
  records of words found by scrub, which the harness does not predict, and
  ``top_all_ports_act`` has not been run with it. ``top_reset`` logs until its
  first reset and again in its last step, through a reset and after it.
  Safe and policer-exceed records are predicted from the descriptors the
  harness's model gives, and ``top_ecc_rmw`` and the policer tests write
  them.
* Records of uncorrectable words are checked in ``top_log_ue`` only by
  cause, table and time, and any number of them is accepted.
  ``top_ecc_rmw`` checks table, target and index, but it also accepts any
  number of records of a word after its injection, because scrub reports a
  word on every pass. The state word injected with frames in flight may
  make no record at all, because the harness cannot tell whether a check,
  which reports nothing, or a charge read it first.

Stream tests
~~~~~~~~~~~~

The tests of per-stream filtering and gating run on the same harness, with
two more reference models. The stream model
(``dv/model/wg_ref_stream_pkg.sv``) covers identification, filters, gates,
sticky flags and end verdicts, and the meter model
(``dv/model/wg_ref_meter_pkg.sv``) covers the two buckets with their
reservations and frame-end charges. The harness compares the stream bits and
the queue of every descriptor with the outcomes that the stream model allows
under the view of the lookup's tag, and a test lookup with every outcome
that the model allows. Two freedoms of the specification are modelled as
windows:

* A gate read between an event that touches its record and the restart
  bound may give the schedule or the restart state.
* A charge or close may apply anywhere in its 256-cycle window, so a meter
  check near it is judged against both orders, as for the policers.

Each flag keeps its set and clear events in cycle order, and a lookup reads
them in ``t0 + 35``, which is dispatch order. The harness expects one
verdict pulse ``f + D`` after every paired frame end and compares
``end_discard_o`` with the model. At the end of a stream test it reads the
six counters of every filter that counted, the red counts against the
colors the meter model judged, the flag registers, ``IRQ_STREAM`` and the
state of every meter once no frame is in flight, when every reservation
must be back to zero. A flag bit that changes within two cycles of its read
is not compared. The stream frames are built with scapy
(``dv/tests/cases/top_stream_frames.txt``, chosen with ``+frame_file=``),
and ``+stream_image=`` names the table image of the walk tests.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - checks
   * - ``top_stream_ident``, ``top_stream_ident_small``
     - large, small
     - null and source keys on every Ethernet port with each method on at
       least one port, keys stored under the method that the port does not
       use, misses, methods none and off, identity entries that lead past
       the build's filters, fixed and wildcard priority specs against every
       PCP, filters whose gate is shut, open or gives an internal priority
       value, meters of any color, test lookups of stream frames in both
       views, and in the small build gate and meter indices past the
       build's counts (the large build's index fields hold no such value,
       so it takes gate 31 and meter 127, which nothing configures). Every
       identifying port always stores two untagged keys whose filters lead
       to a shut gate and a red meter
   * - ``top_stream_gate``, ``top_stream_gate_small``
     - large, small
     - gate lists with internal priority values under minimum-size frames
       on every Ethernet port. Ports ``2k`` and ``2k + 1`` share a gate for
       VID 10, every port has a gate of its own for VID 20, and untagged
       frames meet a gate of length 0. Both ports of a pair complete a frame
       in the last cycle before every edge of their gate and in the first
       cycle at or after it, taking turns at going first, and base times lie
       a little in the past or some way into the traffic
   * - ``top_stream_flip``
     - large
     - three flips that change methods, filters, identity entries and gate
       lists, with directed frames completing in the last cycles before
       each boundary, so that their keys are dispatched on either side of
       it and are judged by the view of their tag
   * - ``top_stream_jump``
     - large
     - steps and adjusts of the timebase in both directions across gate
       edges with minimum-size frames in flight. Frames that completed
       before a jump get the restart state, and the traffic runs on past the
       restart bound, after which every frame is judged exactly again
   * - ``top_stream_load``, ``top_stream_load_small``
     - large, small
     - minimum-size frames on every port, every Ethernet frame in a stream
       whose gate switches every 1 to 2 us and whose meter is active, with
       scrub, shadow writes of the stream tables beside the ACL and label
       writes, and a switchover in flight
   * - ``top_stream_oversize``
     - large
     - frames of 64 to 1,522 bytes on every port into filters whose maximum
       length lies one byte below, at or above a frame size, with and
       without ``block_oversize``. Some frame ends fail their FCS, some are
       muted and some repeated, so verdicts also follow closes and orphans
   * - ``top_stream_capacity``, ``top_stream_capacity_small``
     - large, small
     - a rated set of random stream identity keys (1,024 in the large build,
       256 in the small one) is inserted into the shadow and activated, then
       a second set with no key of the first goes into the new shadow and is
       activated. Every insert must answer ``ST_OK``, and 48 keys of each
       set are found in their own view and not in the other
   * - ``top_stream_sticky``, ``top_stream_sticky_small``
     - large, small
     - port 0 meets a gate that closes on an invalid receive, port 1 sends
       oversize frames to two blocking filters, port 2 meets a meter that
       marks all frames red, and ports 1 and 3 race a sticky close on two
       gates, completing one cycle apart across a closing-to-opening edge in
       either dispatch order. Flips clear the flags whose new configuration
       has ``clear_at_act`` and keep the others, a blocked filter index is
       given to another port's stream, and writes to the flag registers are
       refused and change nothing
   * - ``top_meter_colors``, ``top_meter_colors_small``
     - large, small
     - blind and color-aware meters, coupling, ``drop_yellow`` and
       mark-all-red on four ports, in bursts at line rate and pauses in
       which the buckets refill. A meter left at its boot configuration
       makes every frame red, one filter asks for a priority that its
       frames do not carry, one checks a maximum of 700 bytes, and a flip
       clears the flag of one meter and keeps that of another. In the small
       build a filter also names a meter at the pool size
   * - ``top_meter_police``
     - large
     - a red meter beside a policer with tokens, and green and yellow
       meters beside exceeding policers. The policer beside the red meter
       must stay full with nothing reserved, and every reservation must be
       zero after the traffic
   * - ``top_meter_accuracy``, ``top_meter_accuracy_small``
     - large, small
     - committed and excess buckets of 1 Mb/s to 1 Gb/s over two 1 ms
       windows, the first with ``INCR`` trimmed by +100 ppm, the second by
       -100 ppm after a flip. The offered load exceeds the sum of both
       rates of each meter, and two or three 1G ports share a meter where
       one port would not. Each bucket must admit within 0.1% of its limit
       or within 1,518 bytes
   * - ``top_stream_integrity_walk``, ``top_stream_integrity_walk_small``
     - large, small
     - arm walks rejected by a wrong checksum of each stream table and of
       the globals, then one accepted with the checksums that zlib gives
       for the table image
   * - ``top_stream_integrity_lock``
     - large
     - stream table writes that reach the shadow view only, writes refused
       while locked and held in DRAIN, gate values refused with
       ``ST_BAD_VALUE``, and filter counter clears and meter state repairs
       served in every epoch state
   * - ``top_stream_integrity_test_lookup``
     - large
     - host test lookups through filters, gates and meters of both views,
       which must change no counter, flag or reservation
   * - ``top_stream_integrity_reset``
     - large
     - reset under stream traffic, a flag read and a ``STREAM_METHOD``
       write held into the open cycle, then the boot image of every stream
       table
   * - ``top_stream_integrity_ecc``, ``top_stream_integrity_ecc_small``
     - large, small
     - flipped bits in every stream RAM. Single errors are corrected and
       counted, uncorrectable identity, filter and meter configuration
       words make their decisions safe, a counter word is zeroed and
       flagged ``invalid``, a meter state is emptied, and a walk rejects an
       uncorrectable list entry

The stream tests run on seeds 1 to 3, and the meter and integrity tests on
seeds 1 and 2.

Rows Q1 to Q5 of the design review are covered as follows:

.. list-table::
   :header-rows: 1

   * - row
     - case
     - covering tests
   * - Q1
     - the meter and the policer committed on each other
     - ``top_meter_police``. At unit level, ``stream_stage`` checks the
       meter commit of ``t0 + 35`` on the verdicts known then, ``resolve``
       the cancelled policer check of a stream drop, and ``frame_end`` the
       charge or close of every reserving decision, dropped ones included
   * - Q2
     - the stream key formed at parse time
     - ``top_stream_flip``, and ``stream_stage``, which takes the method
       from the view of the dispatch tag
   * - Q3
     - sticky flags shared by both views and cleared by host writes
     - ``top_stream_sticky`` (flags cleared or kept by flips, a reused
       index, refused flag writes), the flip clears of ``stream_filter``,
       ``stream_gate`` and ``flow_meter`` with a set in the clear cycle,
       and SLVERR on flag writes in ``host_regs``
   * - Q4
     - gate records that assumed time only moves forward
     - ``top_stream_jump`` and ``stream_gate`` (reads under steps and
       adjusts against the ideal schedule, stale jump generations, restarts
       within the bound)
   * - Q5
     - sticky flags acting in lookup order instead of completion order
     - ``top_stream_sticky`` (two ports racing a sticky close in either
       dispatch order), and the stream model, which reads flags in
       dispatch order in every stream test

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
       the shadow kept, given a new default action or missing a label whose
       key lies in bucket 0 of both ways; the new walk's ``WALK_CRC`` and
       verdict; an arm after a late reject
   * - ``cex_drain_hold``
     - E3, E4
     - a default action written two cycles after the flip is answered at
       ``b + 54`` with the state DRAIN until then, and the test lookup
       dispatched at ``b - 16`` still decides with the old action
   * - ``top_drain_command``
     - E3
     - a ``CMD_GO`` of an IPv4 label insert written in DRAIN is answered
       after DRAIN ends with ``ST_OK``, the key is found in view 0 (the new
       shadow) and not in view 1, and a walk of the new shadow view gives
       the label table's zlib checksum with the entry
   * - ``epoch_ctrl``, ``hash_cuckoo``, ``hash_table``, ``walk_top``
     - E1, E4, H2, H3, H4
     - HELD waits for busy engines and DRAIN length against the model; the
       revisit path and lookups during every move; inserts with scrub
       running; an insert refused while armed

Each of these tests was run on a copy of the RTL with one decision undone,
while ``cex_arm_engine``, ``cex_rearm`` and ``cex_drain_hold`` still had
benches of their own. Those decisions are now rows M42 to M50 of the mutant
table, which ``make mutants`` runs against the arm scenarios of the harness
and the unit test ``epoch_ctrl``. ``cex_drain_hold`` fails with writes not
held in DRAIN and with DRAIN 52 or 36 cycles long, because its DRAIN checks
use the specified 53 cycles and not the package constant. ``cex_rearm``
fails when a hashed table ignores a walk start while its walk runs, when it
goes back to its first bucket only when no walk runs, and when it feeds the
step in flight of the abandoned walk into the new one. ``cex_arm_engine``
fails without the lock in WALK. It passes when HELD does not wait for the
engines or does not lock, because the host port answers ``CMD_GO`` only
after the table's response, and ``epoch_ctrl`` fails on both.
``hash_cuckoo`` fails when the search may reuse a slot of its own path. No
such copy was made for H2 and H3. The moves check that their target is
free, so a forward path stops with ``ST_UE``, and a scrub step cannot be
split without a second write port.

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
       cycles of every frame and fails on any difference from ``D``, in
       every harness test; ``release_once`` proves it for the release line
       of the formal build
   * - 100% of frames get a decision
     - one descriptor per header, the harness's count of decisions, lost
       headers and headers cut by reset against the headers sent, and
       ``KEYQ_OVF``, ``OVERRUN`` and ``LOST`` against their expected counts
       (0 except in ``top_overrun``)
   * - the flip lands at the first boundary ``b`` with
       ``time(b) >= T``, never early and at most 16 cycles late, and no
       decision mixes epochs
     - an assertion on ``FLIP_TIME`` and the time model in the harness,
       ``EPOCH_STATE`` read around the flip, every descriptor compared with
       the model under the epoch active at its dispatch boundary, and
       ``epoch_flip`` for the controller alone
   * - each policer admits within 0.1% of rate times time plus burst, or
       within one maximum frame, whichever is larger
     - ``top_policer_accuracy``: admitted bytes summed over two 1 ms
       windows through ``wg_top``, for 1, 10, 100, 500 and 1,000 Mb/s with
       the increment trimmed by +100 ppm and for 1, 10 and 1,000 Mb/s with
       -100 ppm. The allowance is the largest frame of the traffic (462
       bytes). On seeds 1 to 3 (``make test``) the errors are +48 to +382
       bytes at 1 Mb/s, +34 to +226 bytes at 10 Mb/s, -35 to +159 bytes
       (-0.24% to +1.11%) at 100 Mb/s, -206 to +114 bytes at 500 Mb/s and
       -93 to +20 bytes (-0.07% to +0.02%) at 1,000 Mb/s with +100 ppm,
       and 0 to +76 bytes at 1 Mb/s, +9 to +161 bytes at 10 Mb/s and
       -212 to +113 bytes (-0.16% to +0.09%) at 1,000 Mb/s with -100 ppm.
       At 1 and 10 Mb/s the limit itself is a few frames at most, so only
       the per-decision check of the model is tight there. An error above
       the limit stays below one frame, because a frame is admitted only on
       a positive balance. One below it is the tokens left at the window's
       end, at most the rate times the longest gap between the policer's
       frames, so the 100 Mb/s policer takes port 1's IPv6 frames, whose
       gaps in the order of the frame list last at most about 11 us, against
       29 us for IPv4. Fed with port 1's IPv4 frames, a Verilator run fell
       407 bytes short at 100 Mb/s. At unit level,
       admitted bytes are summed over 1 ms
       windows for rates of 1, 10, 100 and 1,000 Mb/s, with the increment
       trimmed by +100 and -100 ppm, in ``policer_accuracy_plus`` and
       ``policer_accuracy_minus`` (``make test``). The largest error is
       1,393 bytes, at 1 Mb/s with 1,518-byte frames, which is 92% of the
       one-frame allowance. It comes from the admission rule, which lets a
       whole frame through on any positive balance. At 1,000 Mb/s the error
       is -36 bytes (-0.03%) with 64-byte frames
   * - the fixed delays hold and every frame gets a decision with the
       stream stages under minimum-size frames, gates switching, meters
       active, scrub, host writes and a switchover in flight
     - ``top_stream_load`` and ``top_stream_load_small`` with the
       queue-manager model as above. Every Ethernet frame is in a stream
       whose gate switches every 1 to 2 us and whose meter is active. Seed
       1 of the large build decides 17,544 of 17,544 headers, 7,958 of them
       through the stages and 3,316 at a closed gate
   * - every frame is judged by its gate's state at its header completion
       time, to the nanosecond
     - the stream model judges every gate read from the schedule of the
       specification at the completion time of the frame's header, and the
       harness compares every descriptor. ``top_stream_gate`` and
       ``top_stream_gate_small`` complete frames in the last cycle before
       and the first cycle at or after every edge of their gates, and
       ``stream_gate`` compares every record read with the ideal schedule
       at and near its edges
   * - each meter bucket admits within 0.1% of rate times time plus burst,
       or within one maximum frame, over 1 ms, for 1 Mb/s to 1 Gb/s with
       the increment trimmed by +100 and -100 ppm
     - ``flow_meter_accuracy_plus`` and ``flow_meter_accuracy_minus``
       measure both buckets of eight meters at 1, 10, 100 and 1,000 Mb/s
       with 64-byte and 1,518-byte frames. The largest error is 1,393
       bytes at 1 Mb/s with 1,518-byte frames (91.8% of the allowance),
       from the same admission rule as the policers. Through ``wg_top``,
       ``top_meter_accuracy`` measures 20 buckets a run from 1 Mb/s to
       1 Gb/s, with errors of -557.5 to +605.8 bytes on seeds 1 and 2
   * - every end verdict comes exactly ``D`` after its frame end
     - the queue-manager model expects one pulse ``f + D`` after every
       paired frame end in every harness test and compares
       ``end_discard_o`` with the stream model
   * - a charge or close applies less than 256 cycles after the later of
       its frame end and its decision
     - ``top_charge_window`` and ``top_charge_window_large``: every
       Ethernet frame end in one cycle under full load, each charge timed
       from its policer's state (longest 13 and 30 cycles on seeds 1 to 3,
       see the cases above)

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/*.sv`` under
Verilator. Every Verilator model is built with ``--coverage-line`` and
``--coverage-user`` and the bind files of ``dv/cover``, so ``vtest``,
``vtest-top`` and ``coverage`` share one model per file list and top
(``build/vmodel``, or ``vmodel`` under ``BUILD_DIR``). Each run of ``COVERAGE_TESTS`` writes its own data
file. Unit tests run on every seed of their seeds file, and top-level
tests only on their first seed (``COVERAGE_FIRST_SEED``), because their
runs take most of the time and CI must end within two hours. ``make
test`` runs every seed of every test under the simulator, and ``make
vtest-top`` every seed of the top-level tests under Verilator.
``make coverage-report`` then merges the data of
every run with a census of ``wg_top`` (the small build, every count set to
zero) using ``verilator_coverage``. The census is the data file of one run
of ``tb_top_small``, which holds every point of its ``wg_top``, or, when no
such run left data, that of a model of ``wg_top`` alone run for no cycle.
The census lists every point of the RTL, so a line that no test builds
counts as missed instead of dropping out of the total. The benches and models are not
instrumented, and the report (``dv/scripts/coverage_report.py``) counts
``rtl/*.sv`` only. It gives the hit and total lines and branches of every
file and of the whole RTL, each exclusion with its reason and the points it
removes, and the state of every cover point of the plan.

Verilator counts two kinds of points with ``--coverage-line``, and
``verilator_coverage --filter-type line`` and ``--filter-type branch`` write
each kind into its own lcov file:

* A line point counts the entries of a block: a process, the body of a
  ``case`` item (``default`` included) and each arm of an
  ``if``/``else if``/``else`` chain. A line is covered when a line point
  whose span holds it was entered at least once, and the line figure is
  taken over these lines. A continuous assignment carries no line point, so
  a module of assignments only (``wg_hash_func``) has no point at all.
* A branch point is one side of a decision that stands alone. A plain
  ``if``, with or without an ``else``, gives two, one for the condition
  true and one for false, so an ``if`` without ``else`` must also be seen
  not taken. A conditional operator ``?:`` gives two as well, in a process
  or a continuous assignment. The arms of an ``else if`` chain and the items
  of a ``case`` are line points, not branch points. The branch figure is
  taken over branch points.

Every instance and every build adds to the same source line, and a loop
adds every iteration to one point. The required figure is 90% for each
(``COVERAGE_TARGET``). The target fails on a failed test, a missing tool or
file, a run that left no data, an unparsed line of the data, an exclusion
or cover point that matches nothing, a cover point of the plan that no run
hit, and a figure under ``COVERAGE_FLOOR``, which is set to the required
90%. ``make ci`` runs ``coverage`` after the mutants, so each of these fails
CI.

Exclusions are listed in ``dv/cover/exclusions.txt`` by file and the text of
their first and last line, each with a reason. Three kinds are excluded:
checker logic under ``ifndef SYNTHESIS`` (in ``wg_calendar``,
``wg_host_read``, ``wg_top``, ``wg_policer``, ``wg_rule_counters``,
``wg_rr_arbiter``, ``wg_filter_counters``, ``wg_gate_records`` and
``wg_flow_meter``), constant functions that run only at elaboration for a
``localparam``, which Verilator counts but never executes, and the
``default`` of state machines whose ``case`` lists every state of the
enum. The 21 exclusions remove 167 points, and the coverage report lists
each with its reason and how many of its points were hit. ``wg_fakeram_tile`` is built only with ``WG_FAKERAM``
for synthesis and has no point in simulation.

Model builds
------------

We timed the build of the small build's top-level model with coverage
before changing it. Verilator translates it in about 33 s (``--stats``: 43 MB
of sources into 64 MB of C++ in 115 files, split at the default
``--output-split``), so nearly all of the time goes into the C++ compile.
Each scenario of the harness runs in a process of its own with every task it
calls copied in, and Verilator emits each such process as one coroutine,
which ``--output-split-cfuncs`` does not split (with ``--output-split 5000``
and ``--output-split-cfuncs 2000`` the largest stayed at 52,398 lines).
GCC needs about 15 minutes for the file that holds the largest at ``-O1``
and 23 s at ``-O0``. The whole model compiled at ``-O0`` in 420 s of
processor time. Such a coroutine runs once per test, while the design is
evaluated every cycle, so the runner (``tools/run_tests.py``) compiles each
file that holds a coroutine of over 1,000 lines at ``-O0`` and the rest at
``-O1``:

.. list-table::
   :header-rows: 1

   * - make variable
     - level
     - files
   * - ``OPT_FAST``
     - ``-O1``, ``-O0`` for a file with a coroutine over 1,000 lines
     - the evaluation of the design and the testbench processes
   * - ``OPT_SLOW``
     - ``-O0``
     - construction, coverage set-up and the initial blocks
   * - ``OPT_GLOBAL``
     - ``-O1``
     - the Verilator run-time library

All models and runs of a Verilator test run go under one make with
``--jobs`` slots. Each model's compile shares the slots through the job
server, and each model's runs are made right after its build under the same
slots, so runs of small models go on while the top-level models still
compile. The models with the most tests start first. A model is built once
with coverage and serves ``vtest``, ``vtest-top`` and ``coverage``, and
Verilator skips a translation whose sources are unchanged. The directed
benches ``walk_top``,
``cex_arm_engine``, ``cex_rearm`` and ``cex_drain_hold`` are scenarios of
the harness now, so each build has one top-level model. ``top_smoke`` keeps
its own bench for the netlist runs and is left out of ``coverage``, because
it would need a whole-top model of its own and its checks (a programmed
policy, an arm and a flip, decisions and their cycles, a test lookup and
SLVERR) are also made by ``top_e2e``, ``top_host`` and ``top_protect``.
``make vtest-top`` still runs it.

Four unit tests failed under Verilator, each by a fault of its bench, and
pass now. Verilator stopped with an internal error on an enum item reached
through the hierarchy in the hash environment, ``lookup_ctl`` drew too few
policer checks to meet every case on two seeds, ``frame_end`` wrote single
bits of its port inputs after clearing them in the same process, which
Verilator did not apply, and ``fv_calendar`` left a port at a light load for
the whole run on one seed. A fifth, ``eth_parser_hint``, wrote the lanes of
a snoop beat one by one in the same way, and writes each beat whole now.

``make coverage`` runs every test of ``dv/unit`` but ``top_smoke`` (76
tests, 183 runs): the unit tests, the top-level tests of both builds and the
arm scenarios. The figures below are those of the release run of ``.ci/run``
in a fresh clone, on eight cores shared with layout and equivalence runs.
All 183 runs passed, and their step took 1,611 s. ``TEST_TIMEOUT`` limits
each run in processor seconds, with four times as much wall time.

.. list-table::
   :header-rows: 1

   * - measure
     - hit of total
     - figure
   * - lines of ``rtl/*.sv``
     - 2,247 of 2,277
     - 98.7%
   * - branches of ``rtl/*.sv``
     - 2,420 of 2,457
     - 98.5%
   * - cover points of the plan
     - 137 of 137
     -

Both figures meet the required 90%, and they equal those of the unit tests
and the small build's top-level tests alone, so the large build's tests
and the arm scenarios reach no further line or branch. The lowest files are
``wg_crc_walk`` (85.4% of lines) and ``wg_host_write_channel`` (88.9%).
The cover point last missed, a shadow
table command held in DRAIN (``CmdHeldInDrain_C``), was bound to ``go_i``
of ``wg_host_cmd`` in IDLE with a shadow command and DRAIN's hold, which
``GoOnlyWhenFree_A`` rules out, because a held ``CMD_GO`` never raises
``go_i``. It now watches the ``CMD_GO`` write request, and
``top_drain_command`` hits it.

An earlier run with ``make coverage COVERAGE_JOBS=3`` (170 runs) took
3,225 s, 6,570 s of processor time: 4,193 s for the 85 top-level runs (141 s
at most, ``cex_rearm``) and 726 s for the 85 unit runs (185 s at most,
``hash_cuckoo``), with part of the two top-level models compiled before.
``make coverage`` therefore needs about two processor hours. On two cores
the coverage step alone would take about an hour, so there it would have
to leave CI.

Cover points
------------

Each item of the plan is one or more cover properties in a bind file of
``dv/cover`` (one file per bound module, with the properties on the bound
module's own signals), a ``WG_COVER`` point of the RTL
(``wg_log_master``, ``wg_log_rec``) or, for ``FE_FCS`` and for a header
lost in the cycle in which a descriptor of its port leaves, a property of
the top-level harness. ``dv/cover/cover_points.txt`` names
the property of each item, and the report prints each as hit, with its
count summed over every instance, or missed. Because the census binds every
file into ``wg_top``, a property named there but absent from the data fails
the report. A few items are read as follows:

* the activation time lies at phase ``p`` of a slot when the look-ahead
  compare first holds, while ARMED, in the cycle of phase ``p - 1``, and on
  a boundary when it first holds at phase 15;
* a step across a pending activation is a jump of more than 64 ns in one
  cycle that reaches the time while ARMED, and a step backward is any fall
  of the time while ARMED;
* a move during a flip is a write of the kick engine within 128 cycles of
  the epoch change, which covers DRAIN and the insert it held;
* an uncorrectable word before the ACL winner is one in a lower lane of
  the winning row or in an earlier row than a matching one, and one after
  it is in a higher lane or a later row; one at the winner is its action
  word;
* the saturating reservation is a charge whose release is larger than the
  reservation, which is floored at zero;
* the insert cases are the six rows of the insert table of the
  specification (the first leaves the table unchanged) and an insert with
  no free slot, which starts the kick search.

The stream items are read as follows:

* A stream is identified by a method when an identity lookup with a key of
  that method hits. A miss is a lookup without a hit and without an
  uncorrectable word.
* A gate closed by its restart state gives a closed verdict that does not
  come from the schedule. This covers a restarting record, a stale jump
  generation and a time outside the record's three intervals.
* A record restarts after a jump or after SYNC when the restart engine fills
  a record whose last touch was that event.
* A flip clear clears a flag when the flag holds 1 in the clear cycle and
  its newly active configuration has ``clear_at_act``. A blocked flag set in
  the clear cycle is a set of a filter that the same clear clears.
* The green and yellow items count lookups whose stages reached the meter,
  and the yellow one only without ``drop_yellow``. The red and yellow-drop
  items are cover points of ``wg_stream_stage`` itself, and red counts
  traffic lookups only.
* A coupling overflow is an operation whose committed bucket reaches its cap
  while ``coupling`` is set and the excess bucket is not above its own cap.
* An uncorrectable word of a gate RAM is one that the gate unit reports for
  that target. One of the filter configuration is read by a lookup or
  reported by the filter unit, and one of the meter configuration is met by
  a check or reported by the meter's maintenance. The identity table's is
  flagged in a lookup result, and those of the filter counter and meter
  state RAMs are every uncorrectable read that the unit counts.

The two ``FE_FCS`` items are cover properties of the top-level harness
(``wg_top_harness``), sampled on the falling clock edge. They count on the
harness's model rather than on the design, so a hit means that the
stimulus reached the case, and the ``FE_FCS`` read that follows checks
the design. Several ports are counted in one cycle when the model takes
failed frame ends of two or more ports in that cycle. A clear meets them
when a clear of ``FE_FCS`` is accepted in a cycle in which the model
counts failed frame ends. ``top_frame_end`` and ``top_fcs_timing`` hit
both.

In the unit run above:

.. list-table::
   :header-rows: 1

   * - plan item
     - hit
     - missed
   * - activation time on a boundary and at each phase of a slot
     - 16 of 16
     - none
   * - step forward and step backward across a pending activation
     - 2 of 2
     - none
   * - late arm in HELD and in WALK, walk reject, disarm in HELD, WALK and ARMED
     - 8 of 8
     - none
   * - shadow write held in DRAIN, refused while locked
     - 0 of 4
     - ``ShadowWriteHeld``, ``ShadowWriteRefused``, ``CmdHeldInDrain``, ``CmdRefusedLocked``
   * - each insert case, ``ST_FULL``, ``ST_PROTECT``, a cuckoo move during a flip
     - 9 of 10
     - ``StatusProtect``
   * - uncorrectable word before, at and after the ACL winner, in a label, in a route table and in the trie; trie fault and invalid root
     - 8 of 8
     - none
   * - full key queue, overrun, lost header
     - 3 of 3
     - none
   * - orphan and missing frame end, open-header timeout, timeout off, frame end with the next header and during reset
     - 5 of 6
     - ``EndDuringReset``
   * - policer check and charge within 64 cycles in both orders, exceed, CAN check, close, floored reservation, uncorrectable state, configuration and counter word
     - 9 of 9
     - none
   * - full log FIFO, full ring, error with several writes outstanding, four outstanding, AW and W stalled, ring wrap, ``ENABLE`` cleared with records queued, reset with writes outstanding
     - 9 of 9
     - none
   * - an event meeting a pending event, events of several ports in one cycle
     - 2 of 2
     - none
   * - each record cause written through ``wg_top``
     - 0 of 6
     - ``RecordDeny``, ``RecordExceed``, ``RecordSafe``, ``RecordOverrun``, ``RecordLost``, ``RecordUe``
   * - every interrupt cause raised on its own line, masked and cleared
     - 30 of 30
     - none
   * - W1C against a set, counter clear against an event, read and write of one register in one cycle, access in the open cycle, reset in mid-frame
     - 1 of 5
     - ``ClearMeetsEvent``, ``ReadWriteOneCycle``, ``AccessInOpenCycle``, ``ResetInFrame``
   * - every parse flag, zero, one and two tags, zero to three IPv6 extension headers, each CAN kind
     - 16 of 16
     - none
   * - a test lookup across a flip
     - 1 of 1
     - none

Every missed point lies in the host port or needs ``wg_top``, apart from a
frame end during reset, which no unit bench drives. Some points are hit at
unit level by stimulus that is freer than the block's own environment.
``fv_calendar`` changes the epoch at random, which is how a test lookup
meets a flip there, and ``irq`` raises and clears every cause directly.

Formal
------

``make formal`` runs every ``formal/*.sby`` with SymbiYosys on the formal
build (two 1G ports, two CAN ports, four slots, eight rules), and ``make
formal-slow`` runs those under ``formal/slow``. Each proof covers one unit
in a harness that holds a model of the unit's environment, apart from the
proofs on ``wg_top`` (``top_epoch``, ``top_header``, ``top_cmd_path`` and
``top_globals``), which read the whole ``wg_top`` with the units outside
their path cut (see `Top-level invariants`_). Where the table
names an induction depth or PDR, a pass holds for unbounded time.
``rule_counters_once`` is bounded, so it holds only for the number of cycles
after reset that the table gives (``rule_counters_induct`` holds its
properties for unbounded time). Most files also have a cover task
that must reach every cover point of its harness (``frame_end_spill_free``
has a scripted reach task instead, ``frame_end_spill_small`` and
``policer_charge_rate`` rely on the cover and reach tasks of the formal
build's files on the same harness, and ``acl_view`` and ``policer_view``
have none). The harnesses of ``acl_lowest``, ``calendar_wait``,
``epoch_flip``, ``filter_view``, ``gate_view``, ``log_master_order``,
``log_rec_once``, ``meter_view``, ``release_once`` and the rule-counter
proofs also hold their properties as concurrent SVA, which run in the
simulator in the ``fv_*`` tests. The other harnesses have no simulation
bench. The times in the table were taken on a machine shared with other
work, and ``make ci`` gives the time of each proof of ``make formal`` in
its log.

The rows of ``host_cmd``, ``release_once``, ``top_cmd_path``,
``top_epoch``, ``top_header`` and ``top_globals`` give the times of a run
on the current RTL. These are the proofs whose files read
``wg_eth_parser_finish.sv``, ``wg_host_cmd.sv``, ``wg_release_queue.sv``,
``wg_top.sv`` or a harness that changed with them. The other proofs read
none of these, and ``wg_pkg.sv`` only for constants that did not change:
the bucket counts of the stream identity table changed only in the small
and large builds, and ``stream_id_view`` takes that of the formal build
(four buckets a way), so they were not run again. Each proof was started on
its own with ``make build/formal/<name>.status`` at nice 10, in a separate
build folder, ``top_globals`` beside the other five one after another, and
SymbiYosys ran the tasks of each file side by side. The load average was
about 1 on eight cores before the run, and the processor time is given
beside the longer ones. Every proof of the run passed, each with its cover
task.

The rows of the stream units, and those of ``epoch_flip``,
``frame_end_spill_free``, ``frame_end_spill_wait`` and ``log_rec_once``,
whose harnesses changed with them, give the times of one sweep over the
proofs of ``make formal`` after per-stream filtering and gating was added,
on earlier versions of those files, and were not run again (their files
read none of the changed files but ``wg_pkg.sv``). Each proof was
started on its own with ``make build/formal/<name>.status``, in a separate
build folder and two at a time. The load average was between 25 and 75 on
eight cores during the sweep, so a wall time there is two to four times the
processor time, which is given beside the longer ones. Every proof of the
sweep passed. The proofs on ``wg_top`` were not part of it, nor were the
proofs under ``formal/slow``; ``top_cmd_tables`` and the proofs under
``formal/slow`` other than ``top_globals`` keep the figures of the earlier
runs their rows name.

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - proves
     - engine, depth
   * - ``acl_lowest``
     - ``wg_acl_scan``
     - a lookup of any key returns, exactly ``AclLat`` cycles after its
       start, the lowest valid matching rule of the bank it was tagged
       with (task ``lowest``); one symbolic word of the active bank never
       changes between flips, whatever host commands do (task ``bank``).
       Every word read is assumed to decode without error, lookups come at
       most one a slot after initialization, and flips are at least a drain
       apart with no write, fill, repair or SYNC in flight and no walk
       running. Only lookups tagged with the epoch or, within
       ``OfsAclStart`` cycles after a flip, with the one before are checked.
       A test lookup of the shadow view is left free, because the host may
       change the shadow while it runs
     - smtbmc with bitwuzla, 1, in two tasks. Both covers start from a
       power-up state of zeros. Cover 78 with yices from step 74: a hit
       among several matching rules and a miss among valid rules, reached
       at step 74 with the host restricted to one fill of rules 1 and 2 and
       one flip after it. Cover 45 with boolector: a refused active-bank
       repair (step 36). The file took 269 s in that run, and 168 s alone
       on two cores (166 s of processor time). A hit tagged with the epoch
       before a flip needs two flips a drain apart and has no cover task,
       so it is shown only in ``fv_acl_scan``
   * - ``acl_view``
     - ``wg_acl_scan``
     - for one watched rule word (bank, row and lane) and one watched action
       word, each held free, a word of the active bank never changes
       between two flips, whatever writes, fills, repairs, reads, SYNC,
       scrub and checksum walks run. A scan reads row r of the bank of its
       tag r + 1 cycles after its start, the raw and decoded words it gets
       are those stored there, and its winner's action is read from the same
       bank. The answer of a lookup in the active view therefore comes from
       words that hold between flips, and ``acl_lowest`` shows that it is
       the lowest matching rule of those words. The sequencer invariants
       are those of ``acl_lowest``. Assumed: every word read decodes without error (no
       bit flips), lookups come at most one a slot after initialization,
       and a flip comes at least a drain apart with no write, fill, repair
       or SYNC in flight and no walk running (``top_cmd_path``). Only
       lookups tagged with the epoch or, within ``OfsAclStart`` cycles after
       a flip, with the one before are compared with the stored words, so
       a test lookup of the shadow view is left free
     - smtbmc with yices, 3 (228 s, ``make build/formal/acl_view.status``,
       with one other proof running). No cover task
   * - ``calendar_wait``
     - ``wg_calendar``
     - dispatch only at a boundary, of the head key of the slot's owner
       (port, handle, kind and flags compared) or of a test lookup in a
       spare slot; the dispatch epoch; overflow; the CAN rotation; a head
       key leaves within one round (Ethernet) or one round per CAN port
     - smtbmc with yices, 4 (cover 100)
   * - ``epoch_flip``
     - ``wg_epoch_ctrl``
     - the epoch changes only at a boundary, from ARMED, with the time
       reached in the cycle before; once armed and due it flips within one
       slot unless disarmed; the shadow is locked in HELD, WALK and ARMED.
       WALK follows HELD only with the command engine idle
       (``WalkOnlyEnginesIdle_A``), ARMED follows only a walk that ended
       without error (``ArmedOnlyAfterWalk_A``), and a flip comes at least
       ``DrainCycles`` (53) cycles after the one before, with DRAIN
       lasting exactly that long. The flag clear of the stream units
       (``flip_clear_o``) comes exactly ``FlipClearDelay`` (34) cycles
       after every flip and names the new view
     - smtbmc with yices, 4 (12 s with its cover, ``make
       build/formal/epoch_flip.status``). Cover 40 with yices: a late-arm
       rejection and the step from HELD to WALK (step 3), a disarm in ARMED
       (step 4), a flip (step 17) and a flip after a whole slot armed and
       due (step 33)
   * - ``filter_view``
     - ``wg_stream_filter`` at the formal build (four filters)
     - for one watched configuration word (view and filter), held free, a
       word of the active bank and its ``clear_at_act`` copy in the flag
       unit never change between two flips after initialization, whatever
       host writes, fills, repairs, reads, SYNC, scrub, checksum walks,
       lookups, blocked-flag sets, flag clears and counter updates run.
       Every lookup read of the configuration returns, ``EccLat`` (2)
       cycles later, the word stored at ``{view, filter}`` in its read
       cycle. The helper invariants state that a write works on the bank
       opposite the epoch it was taken in and SYNC reads the bank of that
       epoch, that the sequencer writes only for a write or SYNC, that no
       corrected or uncorrectable word is seen and that every word the
       boot image has written has its copy. Assumed: every word read
       decodes without error (no bit flips). The flip is free, because the
       sequencer checks the epoch before every write and answers
       ``ST_PROTECT`` when it has moved since the command was taken
     - smtbmc with yices, 4 (7 s with its cover, ``make
       build/formal/filter_view.status``). Cover 30 with yices: a
       lookup read of a word with gate and meter enabled (step 3), a
       sequencer write after initialization (step 11) and a flip into the
       bank of a watched word with ``clear_at_act`` set (step 12)
   * - ``frame_end_spill_free``
     - ``wg_frame_end``
     - ``SpillFree_A``, ``LateCloseFree_A`` and ``MeterLateCloseFree_A``,
       restated in the harness: a header never takes a release entry whose
       record still has a send while the spill register of its port holds
       one, and neither a late close nor a late meter close finds its
       register of the port full. The harness is that of
       ``frame_end_spill_wait``, and its grant waits for all four sends are
       assumed.
       Decisions are also assumed to keep the pace and order of the lookup
       path: a decision of a port comes at least a round (64 cycles) after
       the port's previous one, at least ``ParserLat`` + 1 + ``LookupLat``
       = 59 cycles and less than 2(``D`` + 1) cycles after its own header,
       and never names a header older than one already decided. The
       helper invariants, each an assertion, state that a port has at most
       one source with a send to make (its spill register, its two
       late-close registers, which one decision fills together, or one
       record), that this source completed at the port's last
       completion and has waited exactly as long as the port's wait
       counters show, that a header not yet passed by a decision came after
       the last completion unless that completion was a decision, that a
       decided record that is still open is the newest one and the port's
       last completion is at least 59 cycles old, and that the records,
       release ages and generations follow the modelled release line. The
       grant waits come from ``frame_end_spill_wait``, and the refusal
       bounds under them from ``policer_charge_stall`` (task ``stall``) and
       ``rule_counters_stall``. The refusal bounds of the meters and of the
       filter counters are asserted only in simulation
       (``ChargeRefusedBound_A`` of ``wg_flow_meter``,
       ``SduRefusedBound_A``). The pace and order come from the lookup
       path: a key follows its header by ``ParserLat`` (``top_header``), the
       calendar dispatches only the head key of a slot's owner at a slot
       boundary and a head key leaves within a round (``calendar_wait``),
       which with a key queue of two keeps a decision within 186 cycles of
       its header, and the decision is written in ``t0 + LookupLat``
       (``top_epoch``)
     - smtbmc with yices, k-induction depth 3 (567 s for the file, ``make
       build/formal/frame_end_spill_free.status``, the induction 488 s with
       116 s of processor time). Task ``reach`` (abc bmc3, expected to
       fail, 565 s with 186 s of processor time) drives a scripted run
       within the same assumptions in which port 0 moves a charge and a
       meter charge into its spill register and port 1 then holds a late
       close and a late meter close. It reaches both at step 194, so the
       assumptions leave room for every register. A cover task with yices
       took three minutes to reach step 18 before the meter sends were
       added, so none is kept
   * - ``frame_end_spill_small`` (``formal/slow``, run by ``make
       formal-slow``)
     - ``wg_frame_end`` at the small build (four 1G ports, ``D`` = 192, a
       round of 128 cycles)
     - task ``wait``: the grant waits of ``frame_end_spill_wait`` for four
       ports, a charge within 4 x 13 - 1 cycles and a count within
       4 x 5 - 1. Task ``free``: the properties and helper invariants of
       ``frame_end_spill_free`` from those waits, on the same harness with
       the small build's figures (decisions a round of 128 cycles apart and
       less than 386 cycles after their header, which the lookup path keeps
       within 6 + 2 x 128 + 52 = 314). A port is granted within 52 cycles
       there, inside the 59 between two completions of a port, so it still
       never has two sends at once. The policer's refusal bound under those
       waits is proved at the small build by task ``stall_small`` of
       ``policer_charge_stall``, and the counters' bound only at the formal
       build (``rule_counters_stall``)
     - abc pdr (``wait``) and smtbmc with yices, k-induction depth 3
       (``free``). The file took 581 s (``free`` 234 s) with ``make
       build/formal/frame_end_spill_small.status`` beside other proofs.
       No cover task, because the cover and the scripted reach of the
       formal build run on the same harness. These figures are of the RTL
       of release 1.0. On the current RTL, whose harness also counts the
       meter and SDU sends, ``free`` passed in 207 s, and ``wait`` was
       stopped after about 85 minutes without an answer on a machine
       loaded with a CI run, so the small build's waits are not shown for
       the new sends
   * - ``frame_end_spill_wait``
     - ``wg_frame_end``
     - with the policer and the meters refusing a charge for at most
       ``ChargeStall`` cycles in a row and the rule counters and the filter
       counters an update for at most ``CountStall``, a port that requests
       a charge or a meter charge is granted within 2 x 13 - 1 cycles and
       one that requests a count or an SDU count within 2 x 5 - 1,
       whatever its headers, frame ends, FCS flags and decisions (with
       their metered and matched flags). The
       release line is modelled per port, and decisions name a waiting
       entry before its due cycle at any rate. A decision may also name an
       entry that is not waiting, or the previous occupant of an entry,
       and is then late. This is the grant wait ``G`` of the spill-register
       argument in the microarchitecture, which has no ``fv_*`` test of its
       own
     - abc pdr (467 s with its cover, ``make
       build/formal/frame_end_spill_wait.status``, the proof 466 s with
       125 s of processor time). Cover 60 with yices: the count and SDU
       waits at their bound (step 13) and the charge and meter charge
       waits at theirs (step 28)
   * - ``gate_pick`` (``formal/slow``, run by ``make formal-slow``)
     - ``wg_stream_gate`` at the formal build (two gates, lists of four
       entries)
     - for one watched record (view and gate), held free, a lookup read of
       it gives ``GateLat`` (3) cycles later the verdict that the harness
       picks from the record with full 64-bit times: the restart state
       (``restart_open``, no internal priority value, no schedule) while the
       record restarts, when the request's jump generation is not the
       record's or when the completion time falls outside the record's
       three intervals, and otherwise the state and internal priority value
       of the interval that holds the completion time, with the gate's
       ``closed_on_invalid`` (task ``pick``). While the record is neither
       restarting nor touched, every verdict from the schedule equals the
       schedule of the specification, which the harness computes directly
       from the base time, the list and the completion time
       (``initial_open`` before the base time or with length 0, otherwise
       the entry whose interval holds ``(T - base) mod C``). The internal
       priority value is compared for open verdicts only, because a closed
       entry gives none. The helper invariants state that the record holds
       three intervals of its schedule in a row (``window``, split by a
       fill, an advance or neither in the cycle before), that the restart
       engine's captured list, sums, division operands, remainder and edges
       match the configuration it works on, state by state (``engine``,
       split by state), that every sequencer stage that holds the record
       carries its edges and next entry (``stages``), that holds, pending
       restarts, generations and stage slots are consistent (``records``),
       and that the host port and boot image keep every word and its copies
       and touch a record whose words change (``maint``). Each check task
       asserts one group or one case and assumes all five groups in the
       cycle before. Assumed: every word read decodes without error (no bit
       flips), time advances by at most 3 ns a cycle or jumps with the next
       generation, and a read comes after initialization, names a gate
       below the build's count and, in the current generation, completed
       since the last jump and less than 2^32 ns ago. Times and base times
       stay below 2^63 ns, and the watched schedule is read within two list
       cycles of its base time. The divider's outputs are cut and replaced
       by its result for a dividend below twice the divisor, which task
       ``divider`` checks on ``wg_gate_divider`` (done exactly 65 cycles
       after its start with the remainder and quotient flag of its
       operands, bounded at 67 cycles). ``fv_gate_pick`` and
       ``fv_gate_divider`` run the properties in the simulator, the first
       without the two-cycle bound for 300,000 cycles a seed, the second
       for 3,000 divisions a seed with operands of every size
     - smtbmc with bitwuzla, 4, in 11 check tasks and ``pick``, and BMC of
       depth 67 for ``divider``. The 11 check tasks, ``divider`` and the
       cover passed with ``make -j8 build/formal/gate_pick.status`` on a
       machine loaded with other work (1,019 s of processor time, the last
       check task after about 2,235 s). Task ``pick`` is not decided: its
       base case passed, and its last induction step was stopped after 50
       minutes (Known issues). Cover 70 with yices: a restart verdict of a
       record that is not restarting (step 22), a closed verdict whose
       previous interval is the initial state (step 25) and an open verdict
       in the second list cycle (step 29)
   * - ``gate_restart_endless``
     - ``wg_gate_restart`` at the small build
     - the restart engine reaches ``RS_WRITE``, where it offers a record
       fill, only after ``RS_CONFIG_DATA`` has loaded ``endless_q`` since
       the last reset, so the flag's reset value is never read (the lemma
       behind mutant M57). Every input is free, and the first cycle is
       assumed in reset
     - abc pdr (5 s with its cover, ``make
       build/formal/gate_restart_endless.status``). Cover 30 with yices: a
       fill after a load (step 5)
   * - ``gate_view``
     - ``wg_stream_gate`` at the formal build (two gates, lists of four
       entries)
     - task ``bank``: for one watched configuration word (view and gate)
       with its copies (``restart_open``, ``closed_on_invalid``,
       ``clear_at_act``) and one watched list entry (view, gate and entry),
       each held free, a word of the active bank never changes between two
       flips after initialization, whatever host writes, fills, repairs,
       reads, SYNC, scrub, checksum walks, lookups, restarts, timebase
       jumps, closed-flag sets and flag clears run. Every read of either
       RAM returns, ``EccLat`` (2) cycles later, the word stored at its
       address in its read cycle, and after initialization a record whose
       configuration word or list entries change is touched in the cycle in
       which the new word is first stored, so it restarts. Task ``touch``:
       commands touch only records of the shadow view and hold only its
       restarts, and a command that may write works in the epoch it was
       taken in. The helper invariants are those of ``filter_view`` for
       both RAMs, and ``touch`` adds that the harness's record of the
       command in flight matches the sequencer's. Assumed: every word read
       decodes without error (no bit flips), and in ``touch`` no write,
       fill, repair or SYNC is in flight at a flip (``top_cmd_path``). The
       flip is free in ``bank``, because the sequencer checks the epoch
       before every write
     - smtbmc with yices, 4, in two tasks (60 s for the file, ``make
       build/formal/gate_view.status``, ``bank`` 20 s and ``touch`` 14 s).
       Cover 40 with yices: a list write after initialization (step 19), a
       flip into the bank of a watched word with ``restart_open`` set (step
       20) and a view touch while the sequencer is busy (step 24)
   * - ``hash_view``
     - ``wg_hash_table`` at the parameters of the IPv4 label table of the
       formal build (32-bit key, 8-bit label, four buckets a way)
     - for one watched key, held free, the answer that a lookup of it in
       the active view would get from its two buckets and the stash (hit,
       ``ue`` and result) is the same in every cycle between two flips,
       whatever inserts, deletes, finds, reads, repairs, SYNC, scrub,
       checksum walks, kick searches and moves run. A lookup of the key
       returns, ``HashLat`` cycles after it is presented, that answer of
       its tagged view as of its RAM read cycle (task ``read``). The helper
       invariants state that no word carries a poison mark, the watched key
       lives only in its own buckets, the kick path and every move follow
       the other bucket of their entry, the registered path mask of a
       search matches the path, a move of the watched key runs between its
       own buckets, and every read in flight, candidate word and pending
       write, copy or clear is tied to the stored words and keeps the
       watched answer. The hold property and these invariants make 17
       checks. Each check task asserts one of them and assumes all 17 in
       the cycle before, so together the tasks prove them by induction. The
       hold check is split over four tasks and the clear check over two by
       the RAM write of the cycle before. ``read`` assumes the invariants.
       Assumed: every word read decodes without error (no bit flips), at
       most two lookups a slot and none before initialization (lookup
       control), and no insert, delete, repair or SYNC in flight at a flip
       (``top_cmd_path``)
     - smtbmc with bitwuzla, 1 (21 check tasks) and 5 (``read``). Cover 20
       with yices: a sequencer write after initialization (step 12), a flip
       that changes the watched answer (step 15) and a hit of the watched
       key (step 16). The file passed in 564 s with ``make -j2
       build/formal/hash_view.status`` on a machine shared with other work,
       using 731 s of processor time for its 23 tasks, and no solver run
       took more than 116 s (``read``). ``make formal-bug`` runs task
       ``hold_copy`` on a deliberate test bug
   * - ``hash_view_fdb``, ``hash_view_can``, ``hash_view_mac``,
       ``hash_view_ipv6`` (``formal/slow``, run by ``make formal-slow``)
     - ``wg_hash_table`` at the parameters of the FDB (60-bit key, 43-bit
       route result), the CAN route table (35-bit key, 43-bit route result),
       the MAC label table (60-bit key, 8-bit label) and the IPv6 label
       table (128-bit key, 8-bit label) of the formal build, four buckets a
       way
     - the tasks of ``hash_view`` on the same harness
     - as ``hash_view``. All four pass, and their covers are reached at
       the same steps. With ``make build/formal/<name>.status``, run beside
       a CI run at the lowest priority and then alone, the FDB took
       2,602 s, the CAN route table 908 s, the MAC label table 955 s and the
       IPv6 label table 3,395 s (three tasks at a time). Each takes longer
       than ``hash_view``, so they run outside CI
   * - ``host_cmd``
     - ``wg_host_cmd``
     - a command started by ``CMD_GO`` is sent once, to the table that
       ``CMD_TABLE`` names, with the op, target, view, index, count and
       data that the registers held at ``CMD_GO``. A command whose op is
       not listed for its table (13 tables, the stream tables included), or
       that changes shadow state while the shadow is locked, reaches no
       table and ends with SLVERR (``LockedShadowRefused_A``,
       ``IssueOnlyUnlocked_A``), and during SYNC it is refused at once.
       Writes of the filter counters (targets 1 and 2) and of the meter
       state (target 1) are shared by both views and pass the lock. A
       command that a table answers ends with SLVERR exactly when the
       status is ``ST_PROTECT``, ``ST_LOCKED`` or ``ST_BAD_VALUE``. An
       insert of label 0 into tables 1-3 that passes those checks reaches
       no table and ends with OKAY and ``IRQ_CMD_DONE``, after which
       ``CMD_STATUS`` reads ``DONE`` with ``ST_BAD_INDEX`` and the response
       words are 0. SYNC is
       sent once to every table and ends only when every table has
       answered. While the engine is idle no command is in flight at any
       table. The
       harness decodes the fields and the listed ops itself, from the
       specification. Assumed of the register file and the epoch
       controller, and proved of them by ``top_cmd_path``: ``CMD_GO`` is a
       write of its own address that comes only when the engine lets it,
       writes are word aligned and none comes while a command runs
       (``FieldsHeldInFlight_A``), and SYNC starts only with the engine
       idle. Assumed of the tables, and proved of them by
       ``top_cmd_tables``: a response comes only for a command taken in an
       earlier cycle and not yet answered
     - smtbmc with yices, 3 (8 s with its cover, the induction 7 s with
       7 s of processor time, ``make build/formal/host_cmd.status``).
       Cover 12 with yices: a locked write refused, a gate write answered
       ``ST_BAD_VALUE`` with SLVERR, the end of a SYNC and a locked command
       refused during SYNC (step 3), a policer write taken and a label 0
       insert refused under the lock (step 4), and a filter counter write
       taken under the lock and a label 0 insert answered (step 5)
   * - ``log_master_order``
     - ``wg_log_master``
     - every record accepted is numbered. The writes carry the taken
       records in take order, each once, and a record dropped at a full
       ring is never written. AW and W are valid exactly while a taken write
       owes them a transfer, with the burst shape of the specification and
       the payload held until ready. Each burst goes to the slot after the
       previous one, starting at ``LOG_HEAD``, which advances by one on each
       OKAY response. Responses owed after an error drop their records. A
       take happens at most once a cycle and only when enabled, with fewer
       than four writes outstanding and none owed from an error, and an
       enabled master with nothing outstanding takes a waiting record at
       once. The slave answers only writes whose address and data it took,
       never with EXOKAY, and the ring registers change only while the
       engine is stopped. The helper invariants tie the numbers of the
       records in the FIFO and the write buffer to the expected order, and
       each buffered address to the slot sequence from ``LOG_HEAD``
     - smtbmc with bitwuzla, k-induction at depth 1 on every ring size and
       base (75 s with its cover, ``make
       build/formal/log_master_order.status``). Boolector also closes the
       step with the ring at most 6 and the base below 2^12 (128 s). Cover
       24 with yices, on rings of at most 6 and a base below 2^12: four
       writes outstanding with a full FIFO, a ring-full drop, an abandoned
       response and the head wrapping
   * - ``log_rec_once``
     - ``wg_log_rec``
     - one watched event of any source made while the log is enabled (a
       decision that must be logged, the overrun or lost header of any
       port, an uncorrectable word of any of the 13 tables) gives exactly
       one record with the fields of the specification, a decision's two
       cycles after it and any other at most 28 cycles
       (``2 * NumPorts + NumTableIds + 7``) after it. A decision with a
       filter block, gate close or meter drop whose filter has its log bit
       set gives a stream record, with the three flags and the filter in
       its action field.
       If the source was busy, the source's drop bit rises in the next
       cycle and no record comes. Time is assumed to advance by one every
       cycle, decisions to come at least a slot apart and overrun
       descriptors to be built as the release line builds them. In the
       proof one source is watched for the whole run, which loses nothing,
       because the watch never steers the unit. The helper invariants hold
       the watched event in the source's pending registers or the output
       register, and bound the wait of a pending event of that source by
       the arbiter's distance to it and the decision cycles since it was
       loaded (a decision stalls the arbiter for one cycle a slot)
     - smtbmc with bitwuzla, k-induction at depth 1 (116 s with its cover,
       the induction 115 s with 42 s of processor time, ``make
       build/formal/log_rec_once.status``). Before the stream records,
       boolector also closed the step (160 s with the cover). Cover 30 with
       yices: a decision's record and a stream record (step 3), a drop at a
       busy source (step 4), a late uncorrectable-word record (step 5) and
       a late lost-header record (step 7). ``fv_log_rec`` draws the stream
       outcome of every decision and fails without a stream record (7 and
       16 with seeds 1 and 2)
   * - ``meter_view``
     - ``wg_flow_meter`` at the formal build (four meters)
     - for one watched configuration word (view and meter), held free, a
       word of the active bank and its ``clear_at_act`` copy beside the RAM
       never change between two flips after initialization, whatever host
       writes, fills, repairs, reads, SYNC, scrub, checksum walks, checks,
       commits, charges, sweeps and flag clears run. Every configuration
       read of the pipeline returns, ``EccLat`` (2) cycles later, the word
       stored at ``{view, meter}`` in its read cycle. The shared meter
       state is not banked and is not watched. The helper invariants and
       the assumption are those of ``filter_view``, and the flip is free
       for the same reason
     - smtbmc with yices, 4 (41 s with its cover, the induction 21 s,
       ``make build/formal/meter_view.status``). Cover 30 with yices: a
       sequencer write after initialization (step 11), a flip into the
       bank of a watched word with ``clear_at_act`` set (step 12) and a
       read of a word with ``drop_yellow`` set (step 14)
   * - ``policer_charge_rate`` (``formal/slow``, run by ``make
       formal-slow``)
     - ``wg_policer``
     - in any ``ChargeSpan`` (58) cycles in which the charge FIFO holds a
       charge, at least ``ChargeTakes`` (11) charges are taken (read from
       the unit's ``chg_valid`` and ``chg_take`` over the last 58 cycles).
       The harness, its environment and its helper invariants are those of
       ``policer_charge_stall``, whose cover task reaches a span with
       exactly 11 takes
     - smtbmc with yices, k-induction depth 62, longer than the span, so
       that the whole span lies in the induction step (605 s, ``make
       build/formal/policer_charge_rate.status``, with other proofs
       running, so it is kept out of CI)
   * - ``policer_charge_stall``
     - ``wg_policer``
     - an offered charge is refused for at most ``ChargeStall`` (12) cycles
       in a row after initialization, at the formal build (task ``stall``)
       and at the small build (task ``stall_small``). A refused charge is assumed held
       unchanged, and checks to come only after initialization and at
       least a slot apart. Host commands, scrub enable, walk starts,
       commits, epoch, time and every field of a check or charge are free,
       and so is the read data of both RAMs, with its error flags (cut
       points in the script). The helper invariants state that no two ops
       are in adjacent pipeline stages, that the check line holds only the
       last check, at the stage of its age, that a pending check is at most
       two cycles old and leaves the first stage empty while one cycle old,
       that the host sequencer waits for a state access exactly while one
       host read or repair is in the pipeline, that a pending sweep step is
       less than 16 cycles past the sweep timer's wrap, that the charge
       FIFO holds at most its depth and that the refusal run counter stays
       at most 12
     - smtbmc with yices, k-induction depth 16 (5 s each, and 96 s with
       the cover, ``make build/formal/policer_charge_stall.status``, with
       other proofs running). Cover 80 with yices: a refusal run of exactly 12
       cycles (step 77) and a span with exactly 11 takes (step 74)
   * - ``policer_view``
     - ``wg_policer``
     - for one watched configuration word (view and policer), held free, a
       word of the active bank never changes between two flips, whatever
       host writes, fills, repairs, reads, SYNC, scrub, walks, checks,
       charges and sweeps run, and every configuration read of the
       pipeline returns, two cycles later, the word stored at its address
       ``{view, policer}``. Assumed: every word read decodes without error
       (no bit flips). The flip is free, because the sequencer checks the
       epoch itself before every write
     - smtbmc with yices, 4 (5 s, ``make build/formal/policer_view.status``).
       No cover task
   * - ``policer_walk_drop``
     - ``wg_policer_maint``
     - the checksum walk reads its drop flag only in the capture step of a
       walk read, and that step is never reached before a walk start since
       reset, so the flag's reset value is never read (the lemma behind
       mutant M39). The first cycle is assumed in reset
     - abc pdr at the small build (cover 40 with yices at the formal
       build: the capture step of a walk read after a walk start)
   * - ``release_once``
     - ``wg_release``
     - for each of the four ports (one task a port), every allocation gives
       exactly one descriptor exactly ``D`` cycles later and none comes
       otherwise, also with a reset in any cycle. The descriptor carries the
       written result, or the overrun descriptor with the safe action and
       the epoch of the cycle before due. A write whose handle names an
       older occupant of the entry is not taken, and ``LOST`` pulses exactly
       when a header finds the queue full. The watched entry is not taken
       again in its due cycle. Writes are assumed to name a port of the
       build
     - smtbmc with bitwuzla, 2 (55 s with its cover, ``make
       build/formal/release_once.status``; the four port tasks 10 to 32 s
       and the cover 54 s, side by side). Cover 140 with yices, Ethernet
       port, including a header lost in the watched entry's due cycle,
       every point reached by step 129
   * - ``rr_arbiter_bound``
     - ``wg_rr_arbiter``
     - at widths 1, 5 and 11, for any requests and enable, the grant is
       one-hot or zero, goes only to a request, is given whenever the
       arbiter is enabled with a request and never otherwise, and a held
       request waits at most ``Width`` - 1 enabled cycles. These are the
       arbiter's own assertions, which run in simulation in ``rr_arbiter``
       and in every test of its users
     - abc pdr (cover 12 with yices at width 5: a grant after the longest
       wait)
   * - ``rule_counters_once``
     - ``wg_rule_counters``
     - a host read of a watched counter returns the packets and bytes of
       every CAN decision with ``rule_hit`` and every Ethernet update taken
       for its rule, each counted once, as of one cycle between the read's
       acceptance and its response. Decisions of Ethernet ports, without
       ``rule_hit`` or of other rules, including rules one counter pool
       higher, count nothing, a read beyond the pool answers
       ``ST_BAD_INDEX``, every response follows a command and no word reads
       as uncorrectable. Only reads and no-ops are sent, one at a time after
       initialization, and decisions come at least a slot apart. The counts
       are compared as distances from the count at the read's acceptance
     - abc bmc3, bounded at 12 cycles (61 s with its cover, ``make
       build/formal/rule_counters_once.status``). Cover 16 with yices: a
       read of two counted frames, a read with an update in flight and a
       read beyond the pool. ``rule_counters_induct`` proves the same for
       unbounded time
   * - ``rule_counters_induct`` (``formal/slow``, run by ``make
       formal-slow``)
     - ``wg_rule_counters``
     - the properties of ``rule_counters_once`` with its environment, and
       fewer than 2^63 packets and bytes counted while one read is
       outstanding, so the read's window does not wrap (a read can wait
       while Ethernet updates come back to back). Task ``invariants``
       proves the helper invariants. The watched count is the RAM word, or
       the word the write stage stores, plus the updates in s2, s1 and the
       CAN buffer, added in the pipeline's order. Every stored word is a
       clean code word, the read stages equal the RAM, the forward flags
       are exact and the CAN buffer empties before the next decision. Task
       ``read`` assumes them and proves the read and response checks, with
       what a read in flight will return lying in its window
     - smtbmc with bitwuzla, k-induction at depth 1 for each task (369 s
       with the two tasks side by side, ``make
       build/formal/rule_counters_induct.status``, about 3 and 5 minutes of
       one core, so it is kept out of CI). ``read`` counts only once
       ``invariants`` passes
   * - ``rule_counters_stall``
     - ``wg_rule_counters``
     - after initialization an offered update is refused for at most
       ``CountStall`` (4) cycles in a row. A refused update is assumed held
       unchanged and decisions to come at least a slot apart. Host commands
       of any kind, the scrub enable, the rule of an update, every field of
       a decision and the counter RAM's read data and error flags (a cut
       point in the script) are free. The harness is the one of
       ``rule_counters_once``, with its other environment, so
       ``fv_rule_counters`` checks this bound as well
     - abc pdr (4 s with its cover). Cover 40 with yices: a refusal run of
       exactly 4 cycles
   * - ``stream_id_view`` (``formal/slow``, run by ``make formal-slow``)
     - ``wg_hash_table`` at the parameters of the stream identity table of
       the formal build (67-bit key, 8-bit filter index, four buckets a way)
     - the tasks of ``hash_view`` on the same harness
     - as ``hash_view``. Every task passes, and the cover reaches its
       points at steps 12, 15 and 16, as for ``hash_view``. The file took
       2,204 s with ``make -j3 build/formal/stream_id_view.status`` beside
       a CI run, so it runs outside CI
   * - ``top_cmd_path``
     - ``wg_top`` (host register file and epoch controller; every table's
       ready, response and walk outputs, the time, the phase, the walk of
       the globals and the test and log state that the write decode reads
       cut)
     - every table's epoch input is the epoch register, and every table
       gets the walk start. Outside SYNC a command reaches only the table
       instance of the id named at its ``CMD_GO``, with that ``CMD_GO``'s op
       and view, and never as a shadow-changing command refused under the
       lock. No label table is sent an insert of label 0. SYNC reaches the
       tables only in the SYNC state. A command that
       may write (write, fill, insert, delete, repair or SYNC) is taken by
       one of the eight tables with two views only in IDLE or HELD, or for
       SYNC in SYNC. At every flip no such command is in flight at any of
       them, the walk of each has ended, and the flip before came at least
       ``DrainCycles`` (53) cycles earlier. The environment that
       ``host_cmd`` assumes holds. The block opens only with every table
       initialized, and the host port takes no write before. Assumed of
       each table, and proved of
       them by ``top_cmd_tables``: a response comes only for a command
       taken in an earlier cycle and not yet answered, and a walk that has
       ended stays ended until the next walk start. Resets may come in any
       cycle
     - smtbmc with yices, 3 (48 s with its cover, the prove task 47 s,
       ``make build/formal/top_cmd_path.status``). Cover 30 with yices: a
       no-op in flight at the ACL at a flip (step 9), an FDB insert (step
       8) and a trie SYNC taken (step 5)
   * - ``top_cmd_tables``
     - ``wg_acl_scan``, ``wg_hash_table`` at the parameters of each of the
       five hashed tables, ``wg_trie``, ``wg_policer`` and
       ``wg_rule_counters``, one task each, with every RAM's read data and
       error flags cut
     - a table answers only a command that it took in an earlier cycle and
       has not yet answered, a walk that has ended stays ended until the
       next walk start, and initialization once done stays done. Every
       input is free
     - abc pdr (158 s for the nine tasks and their covers,
       ``make build/formal/top_cmd_tables.status``). Cover 40 with yices: a
       response of the ACL, the IPv4 label table, the policer and the rule
       counters. The trie has no cover task, because its initialization
       takes over 256 cycles
   * - ``top_epoch``
     - ``wg_top`` (calendar, epoch controller, lookup control, stream stage,
       resolve and release; every other unit cut, the stream identity
       table, filter, gate and meter at their results and sticky flags)
     - the active view changes only into phase 0. A lookup takes the epoch
       register in its boundary cycle, or the test view for a test lookup.
       Label, FDB, CAN route and trie issues and the policer check
       (``t0 + 36``) come only at their offsets after a dispatch, the ACL
       start (``t0 + 7``), the context into resolve (``t0 + 44``) and the
       release write or test result (``t0 + 52``) come exactly at theirs,
       and each carries the lookup's tag. The write carries the port and
       handle of the dispatched key. The stream identity lookup
       (``t0 + 1``) comes exactly for a lookup whose port has method null
       or source in the globals of its tag, with the tag and the key of
       that method. The filter and gate reads (``t0 + 6``, ``t0 + 9``) and
       the meter check (``t0 + 26``) come only at their offsets with the
       tag, and the meter commit and gate flag set (``t0 + 35``) and the
       filter count only for a traffic lookup whose meter check or gate
       read was presented. The stream outcome comes exactly at
       ``t0 + 41``, with its filter, internal priority value, gate close,
       meter colors and meter reservation from that lookup's identity
       result, gate verdict, meter check and commit, and the release
       write, test result and decision carry it: its flags in stream bits
       [75:72] unless the decision is safe, its internal priority value as
       the queue and its reservation in the decision. The overrun
       descriptor that the release line offers its queues carries the
       active epoch in every cycle. No assumption but a reset in the first
       cycle, and resets may come in any cycle
     - smtbmc with yices, 2 (105 s with its cover, the prove task 52 s and
       the cover 104 s side by side, 56 s and 111 s of processor time,
       ``make build/formal/top_epoch.status``). Cover 30 with yices: a
       flip, label and FDB lookups in view 1, a stream identity lookup by
       source MAC in view 1 and a gate read in view 1
   * - ``top_globals`` (``formal/slow``, run by ``make formal-slow``)
     - ``wg_top`` (epoch controller, calendar and host register file;
       every other unit cut)
     - the globals of the active view never change while the epoch holds,
       and those of the old view never change in DRAIN. DRAIN follows every
       flip for exactly ``DrainCycles`` (53) cycles. Host writes of any
       kind, arm, disarm and sync commands and walk results are free. No
       assumption but a reset in the first cycle, and resets may come in
       any cycle
     - smtbmc with yices, 2 (269 s with its cover, the prove task 232 s
       and the cover 268 s side by side, 311 s and 362 s of processor time,
       ``make build/formal/top_globals.status``; it is kept out of CI).
       Cover 12 with yices: a write to the shadow view (step 4). A cover of a
       flip with the host port's commands as wired needs about 20 steps and
       was stopped at step 7 after two minutes, so it has no task and the
       flip is covered only by ``top_epoch``, where the commands are free
   * - ``top_header``
     - ``wg_top`` (both Ethernet parsers, the CAN key builder, the calendar
       and release; every other unit cut)
     - on every port, a header completes only while the block is open, and
       each completion gets exactly one release entry or one ``LOST`` pulse.
       Exactly one key follows each entry, ``ParserLat`` or ``CanKeyLat``
       cycles later, with the entry's handle and its port, and none follows
       a lost header. Each key is either queued or dropped as a key-queue
       overflow. No assumption but a reset in the first cycle, and resets
       may come in any cycle
     - smtbmc with yices, 8 (44 s with its cover, the prove task 42 s,
       ``make build/formal/top_header.status``). Cover 20 with yices: a
       lost header beside an entry, and overflows of an Ethernet and a CAN
       key queue
   * - ``trie_view``
     - ``wg_trie`` at the formal build (64 nodes, 256 entries, 32 results)
     - for one watched word (pool, index and view), held free, what a
       lookup of the active view takes from it never changes between two
       flips, whatever writes, fills, repairs, reads, SYNC, scrub and
       checksum walks run. That is its repair mark, its membership bit and,
       while it is a member, its content. The roots of the active view
       never change either (task ``hold``). The stored word itself may
       change. A write keeps its active bit, sets the shadow bit, clears the
       shadow mark and may rewrite the content of a word outside the active
       view, and a repair of a word marked for the active view rewrites the
       content and keeps the mark. A
       lookup tagged with view ``v`` reads its family's root of ``v`` one
       cycle after its start, node ``l`` at age 5l + 1, that node's entry
       at age 5l + 4 and the result at age 41, each at the address of the
       walk in the specification. ``TrieLat`` cycles after its start it
       returns the answer (hit, fault, ``ue`` and route) that those words
       give as stored in their read cycles, and it takes from each word only
       the mark and membership bit of ``v`` and the content of a member
       (task ``read``). A lookup of a fixed key in the active view whose
       reads fall between two flips therefore gets the same answer in every
       such cycle. Each task cuts the other side of the RAM ports. ``read``
       proves that the walk reads only in the cycles it reserves and
       ``hold`` that the sequencer keeps out of them, and each assumes the
       other's half. Assumed: every word read decodes without error (no bit
       flips, so a repair of an uncorrectable word is not reached), lookups
       start on slot boundaries or a whole lookup apart (lookup control),
       and no write, fill, repair or SYNC is in flight at a flip
       (``epoch_flip`` and the lock of the host command sequencer)
     - smtbmc with yices, 1 (``hold`` 54 s, ``read`` 113 s). Four
       cover tasks with yices. ``route``, ``refuse_repair`` and
       ``refuse_write`` start from the state that reset and the clearing of
       the RAMs leave, with every word zero (set in the script, because the
       clearing takes 256 cycles), and drive writes and repairs of word 0
       only. ``route`` reaches a one-level route of address 0 in place in
       the active view after its words were written into the shadow view
       and a flip (step 18), ``refuse_repair`` a refused repair (step 10)
       and ``refuse_write`` a refused write (step 11) of an item of the
       active view. ``hit`` (depth 45, skip 44) starts from the route image
       below and reaches a lookup of 10.1.2.3 in the active view that
       answers with the route of 10.1.0.0/16 as a hit, after a host write
       had put a word into the shadow view before the lookup read its
       result (step 44). Its trace must also keep every assertion of
       ``hold`` and ``read``. The file took 439 s with
       ``make build/formal/trie_view.status``, its six tasks sharing two
       cores. The solver of the longest task (``route``) ran 252 s and that
       of ``hit`` 127 s

The ``hit`` cover of ``trie_view`` starts from a route image instead of the
cleared RAMs, because a hit after fills and a flip is 63 steps deep and gave
no answer in 20 minutes. The image holds 10.0.0.0/8 and 10.1.0.0/16 in the
IPv4 trie of view 0, with view 0 active:

* the IPv4 root of view 0 points to node 1 (bitmap bits 0, 10 and 11, base
  4), and every other root is invalid;
* entry 5 holds the route of 10.0.0.0/8 (result 2) and child node 3 (bitmap
  bits 0, 1 and 2, base 8);
* entry 9 holds the route of 10.1.0.0/16 (result 7);
* entries 4, 6, 8 and 10 hold neither a child nor a result.

Each of these ten words has its view 0 bit set, its view 1 bit clear and no
repair mark, and every other word is zero. This is the state that reset, a
flip to view 1, writes of the ten words and of the root into the shadow view
0 and a flip back to view 0 leave, because a write of a cleared word stores
the content and the shadow bit and nothing else. ``route`` shows the same
kind of sequence (writes into the shadow view, then a flip) from the cleared
RAMs. The sequencer starts in IDLE with no command pending, as after any
answered command. The registers that a command leaves behind (index, shadow
view, new content, write data) are loaded again when the next command is
taken, before they are read, and the counters of the clearing are not read
once it has ended, so their start values stand for any others. The harness
encodes the words with the design's SECDED encoder and assumes them and the
root in the first cycle, so a root in the script that differs from the image
leaves the cover unreachable. Nothing is cut in ``hit``, so the invariants
of ``hold`` and ``read`` are checked on its trace from the first cycle on,
with result 7 in view 0 as the watched word. Its environment drives lookups
of 10.1.2.3 in the active view and writes of nodes, entries and results,
with no flip, scrub or walk. The script maps the RAMs to flip-flops for this
task only. With the RAMs as SMT arrays, yices found no trace in 5 minutes,
even with the write and the lookup pinned to fixed cycles.

The environment of each harness is assumed, not proved. 

The view proofs have a counterpart in simulation. ``dv/views/wg_view_hold.sv``
is bound to every hashed table, the ACL, the trie and the policer's
configuration read in every top-level test (the file lists of the top-level
benches name it). It remembers the answers of up to eight keys looked up in
the active view since the last flip and asserts that a later lookup of the
same key gets the same answer. Answers of lookups that meet a flip or an
ECC event of the table are not compared, because the tests inject bit flips
on purpose. Each run prints the number of answers compared per table
(``top_cuckoo_flip`` with its three seeds compared 3,943 to 4,742 answers
in the IPv4 label table, 163 to 183 in the ACL, 167 to 305 in the trie and 0
to 459 configuration reads of the policers).

Not proved yet:

* the table view proofs and the decision invariants under bit flips
  (every table proof assumes that each word read decodes without error);
* the ACL scan's rules under uncorrectable words (``acl_lowest`` assumes
  every word decodes without error);
* ``SpillFree_A`` and ``LateCloseFree_A`` of ``wg_frame_end`` in the large
  build. ``frame_end_spill_free`` and ``frame_end_spill_small`` prove them
  for the formal and small builds, where a port is granted within 26 and
  52 cycles, inside the 59 cycles between two completions of a port, so a
  port never has two sends at once. In the large build ``G`` is 60 cycles
  and comes from the policer's take rate rather than from ten refusal runs
  in a row, so the wait proof would need the take rate as its assumption,
  and a second send can complete while the first still waits, so the
  helper invariants would have to count two sources and their waits;
* the policers' token arithmetic, which the policer tests check against
  the model (``policer_view``, ``policer_charge_stall``,
  ``policer_charge_rate`` and ``policer_walk_drop`` prove the policer's
  views, refusal bound, take rate and walk drop);
* host writes of a counter racing its updates. The rule-counter proofs
  send only reads, so these are checked in simulation in
  ``rule_counters``. Before the helper invariants of ``rule_counters_induct``
  added the pending updates in the pipeline's order, they added them as
  one sum, and the induction step did not finish with boolector in 15
  minutes, with z3 in 25 or with bitwuzla in 4, although the same
  invariants passed with 8-bit counters. One step with the invariants and
  the read checks together did not finish in 10 minutes either, hence the
  two tasks. Yices 2.7.0 is not used for these steps, because it returned
  induction counterexamples in which a 64-bit increment also set bit 63,
  which boolector and z3 proved correct on the same model.

Top-level invariants
~~~~~~~~~~~~~~~~~~~~

The whole ``wg_top`` of the formal build is too large for one proof from
reset. After ``prep``, ``memory_map`` and ``flatten`` it holds 34,118 cells,
of which 4,431 are flip-flop cells (most of them whole words), and its first
decision comes only after the boot image is written (256 trie entries, at
one word a cycle more than 256 cycles) and a lookup has run. A bounded run
deep enough to reach one decision would need several hundred steps on that
model, while the unit proofs above already slow down to minutes a step below
30 steps.

We therefore split each top-level invariant into properties of the units and
of the logic in ``wg_top`` between them. The pieces on ``wg_top`` itself
(``top_epoch``, ``top_header`` and ``top_globals``) read the whole RTL and
cut every net by which a unit outside the path feeds it (``cutpoint`` in
the script), so each such net is a free input in every cycle and the proof
holds whatever that unit does. All three are k-induction proofs, so they
hold for unbounded time, and all three let the reset come in any cycle.
They assume nothing of a neighbour. Where a unit proof below assumes
something of its neighbour, the piece that proves it is named. The table
proofs of item 4 are taken with the assumptions given in their own rows.

**Every decision is the result under exactly one epoch, the one active
when its slot began.** The pieces are:

#. The active view changes only into the first cycle of a slot
   (``top_epoch``, with every input of the epoch controller free and the
   calendar's phase as wired). The controller flips only from ARMED with
   the time reached in the cycle before (``epoch_flip``).
#. A lookup dispatched in boundary cycle ``b`` takes the epoch register's
   value in ``b`` as its tag, or the host's test view for a test lookup
   (``top_epoch``, and ``calendar_wait`` for the calendar alone).
#. Every table issue, the policer check, the context into resolve and the
   release write or test result of that lookup carry its tag, each at its
   offset, the last at ``t0 + LookupLat`` = 52 (``top_epoch``). Lookup
   control and resolve index the globals only by that tag. This is read
   from the RTL, and the harness proves that resolve keeps the tag in the
   held descriptor until the write.
#. A table answers a lookup tagged ``v`` from view ``v``, and a lookup of a
   fixed key in the active view answers the same in every cycle between
   flips, whatever host commands and moves run. This is proved for the
   ACL (``acl_view``), the policer configuration (``policer_view``), the
   trie (``trie_view``) and the hashed tables (``hash_view`` at the
   parameters of the IPv4 label table, and ``hash_view_fdb``,
   ``hash_view_can``, ``hash_view_mac`` and ``hash_view_ipv6`` at those of
   the other four, ``make formal-slow``). Every table proof assumes that
   no word read has a bit flip. The simulation check ``wg_view_hold`` runs
   the same rule in every top-level test.
#. The release line emits the written result unchanged at the due cycle,
   and an entry without a result leaves the overrun descriptor of the epoch
   of the cycle before due (``release_once``). The overrun descriptor
   offered to the queues carries the active epoch (``top_epoch``).

By 1 the tag taken at ``b`` is the view that is active for the whole slot
that starts at ``b``. By 3 every read of the lookup is made in that view and
ends by ``b + 52``, and by 4 every table answers it from that view. A flip
after ``b`` turns the view into the shadow, and DRAIN (``DrainCycles`` = 53)
holds shadow writes until the lookup has written its release entry. By 5 the
descriptor is the result so written, or the overrun descriptor whose epoch
is the one active in the cycle before due, which the specification
requires. For the globals, ``top_globals`` proves that the active view holds
between flips, that DRAIN lasts ``DrainCycles`` = 53 cycles after every flip
and that the old view holds through it. For the tables, the same holding of
the old view through DRAIN is part of the host-write invariant below.

**Every header gets exactly one decision.** The pieces are:

#. A header completes only while the block is open, and each completion
   takes exactly one release entry or raises ``LOST`` once
   (``top_header``).
#. Exactly one key follows each entry, with the entry's handle and its
   port, and none follows a lost header (``top_header``).
#. Each key is queued or dropped as a key-queue overflow, never both
   (``top_header``). A queued key is dispatched exactly once, in order,
   within its port's longest wait (``calendar_wait``). Its assumption that
   keys of port ``p`` carry port ``p`` is proved by 2.
#. Each traffic dispatch gives exactly one release write, 52 cycles later,
   with the port and handle of its key, and a test lookup gives none
   (``top_epoch``).
#. Every entry gives exactly one descriptor exactly ``D`` cycles after its
   allocation and nothing else comes, with the written result if the write
   came by ``due - 1`` and the overrun descriptor otherwise
   (``release_once``, every port). A write with the handle of an older
   occupant is not taken. Its assumption that a write names a port of the
   build follows from 2 to 4.

A completed header thus takes an entry or is lost (1), and by 5 an entry
gives one descriptor at its delay whatever becomes of its key. A write
carries the handle of a dispatched key (4), and a key carries only the
handle of its own allocation (2), so the key of a dropped request is never
written and its entry overruns, as the specification requires.

**Host writes never alter the active epoch.** The pieces are the table
proofs of item 4 above, the shadow lock of ``epoch_flip`` (HELD, WALK and
ARMED), and for the globals ``top_globals``, which runs the register file's
write path as wired (the SLVERR and hold rules of the write decode
included). The write path of table commands, from the command engine to
each table's shadow view, is proved by ``top_cmd_path``, ``host_cmd`` and
``top_cmd_tables`` (below). With the table proofs of item 4 this invariant
is proved for the globals and every table, under the assumption that no
word read has a bit flip.

For the tables, ``top_cmd_path`` runs the register file and the epoch
controller as wired and proves what the table proofs assume of their
neighbours at a flip. ``host_cmd`` proves the command engine alone under
the environment that ``top_cmd_path`` shows, and ``epoch_flip`` proves the
controller's part. The table below matches each neighbour assumption of the
table proofs with the proof that discharges it. One rests on several
proofs together.

.. list-table::
   :header-rows: 1

   * - assumption
     - made by
     - discharged by
   * - the table's epoch input is the epoch register
     - every view proof
     - ``top_cmd_path``
   * - no write, fill, insert, delete, repair or SYNC in flight at a flip
     - ``hash_view``, ``trie_view``, ``acl_view``, ``acl_lowest``
     - ``top_cmd_path``. A no-op or read may still be in flight at the
       flip (a cover of ``top_cmd_path`` reaches it at step 9), and the
       ACL proofs allow it
   * - no checksum walk running at a flip
     - ``acl_view``, ``acl_lowest``
     - ``top_cmd_path``, with the tables' walk behaviour below
   * - flips at least ``DrainCycles`` apart
     - ``acl_view``, ``acl_lowest``
     - ``top_cmd_path``, ``epoch_flip``
   * - at most one ACL start a slot, at most two hashed lookups a slot,
       trie starts whole slots apart
     - ``acl_view``, ``hash_view``, ``trie_view``
     - ``top_epoch`` (each issue only at its offset after a dispatch, and
       dispatches only in phase 0)
   * - a checked ACL start is tagged with the epoch, or within
       ``OfsAclStart`` cycles after a flip with the one before
     - ``acl_view``, ``acl_lowest``
     - ``top_epoch`` for traffic. A test lookup carries ``TEST_VIEW`` and
       may search the shadow view. The ACL proofs then check nothing of
       its answer, so the test lookups of the shadow view rest on
       ``fv_acl_scan`` and the top-level tests
   * - no lookup before the table's initialization
     - ``acl_view``, ``acl_lowest``, ``hash_view``
     - no single proof. The block opens only once every table reports
       initialization (``top_cmd_path``), which then stays done
       (``top_cmd_tables``), a header completes only while the block is
       open (``top_header``), and the host port takes a test lookup only
       once open (``top_cmd_path``)
   * - every word read decodes without error
     - every view proof
     - none. It is an assumption about the memories, not about a
       neighbour

``top_cmd_path`` and ``host_cmd`` in turn assume two things of each table,
whose outputs they cut: a response comes only for a command taken in an
earlier cycle and not yet answered, and a walk that has ended stays ended until the
next walk start. ``top_cmd_tables`` proves both for every kind of table.

The same properties run in simulation in every top-level test as
assertions of ``wg_top``: ``FlipAtBoundary_A``, ``DispatchView_A``, one
view check per table issue (``MacLabelView_A`` to ``AclView_A``),
``CheckView_A``, ``ContextView_A``, ``ContextTest_A``, ``WriteView_A``,
``WritePort_A``, ``WriteHandle_A``, ``TestView_A``, ``DrainAfterFlip_A``,
``ActiveGlobalsHeld_A``, ``OldGlobalsHeld_A``, and per port
``HeaderEntry_A``, ``KeyHandle_A`` and ``OverrunView_A``.

Stream proofs
~~~~~~~~~~~~~

The stream stages join the invariants through the same split.

* ``top_epoch`` covers the stream stage and resolve with the stream
  identity table, filter, gate and meter cut at their results and sticky
  flags. It proves that every stream read of a lookup carries the lookup's
  tag and the key of its tag's method, and that the stream outcome of the
  decision comes from that lookup's own results (its row in the Formal
  table).
* The banked configurations of the stream filters, gates and meters hold
  between flips, whatever host commands, SYNC, scrub and walks do
  (``filter_view``, ``gate_view`` and ``meter_view``). ``gate_view`` also
  shows that a changed
  word restarts its record and that commands touch only shadow records.
* The stream identity table is the hashed table at its own parameters,
  proved by the tasks of ``hash_view`` (``stream_id_view`` in
  ``formal/slow``).
* The gate record's verdict against a direct reference of the schedule
  (``gate_pick`` in ``formal/slow``) proves its invariants and its divider
  check, but its main task ``pick`` is not decided (Known issues).
* Host writes to tables 9 to 12 reach only the shadow view or get an error
  response (``top_cmd_path``, extended to those tables, and ``host_cmd``).
* The frame-end proofs (``frame_end_spill_wait`` and
  ``frame_end_spill_free``) count the meter charges and closes and the SDU
  counts among the sends. They assume the refusal bounds of the flow meter
  and the filter counters, which are assertions in simulation only (Known
  issues).

The simulation benches ``fv_filter_view``, ``fv_gate_view``,
``fv_meter_view``, ``fv_gate_pick`` and ``fv_gate_divider`` run the same
properties as concurrent assertions in the simulator.

Second solver
~~~~~~~~~~~~~

Yices 2.7.0 returned induction counterexamples on the rule-counter harness
in which a 64-bit increment also set bit 63 (Known issues), so every proof
whose prove task runs on yices has been run once more with bitwuzla.
``make formal-solvers`` copies each proof file into
``build/formal-solvers/bitwuzla``, switches its smtbmc engine from yices to
bitwuzla, makes the paths of ``[files]`` absolute and runs the prove tasks
that ran on yices, basecase and induction alike. Nothing else in the copy
changes, and both solvers get the same SMT-LIB model of each task. The
target writes one line per proof and fails on any of these:

* a copy that is equal to its file, or in which a selected task still runs
  yices or any solver but bitwuzla
* a task log that does not show bitwuzla answering
* a task that ends in a counterexample, an unknown result, an error or a
  time-out, or that did not run

``SOLVER_PROOFS`` holds the fourteen proofs of ``make formal``, and
``make formal-solvers-slow`` runs the three of ``formal/slow`` listed in
``SOLVER_SLOW_PROOFS``. ``SOLVER_ENGINE=boolector`` runs boolector instead,
and ``SOLVER_MODES="prove cover"`` adds the cover tasks that run on yices.
We chose bitwuzla because it already runs the induction steps of
``rule_counters_induct``, ``hash_view``, ``log_master_order`` and
``log_rec_once`` on the same engine. It decided all fourteen proofs of
``make formal``, so boolector was not needed.

Cover tasks only show that the assumptions leave the covered states
reachable, so the comparison rests on the prove tasks. We also ran the
cover tasks with bitwuzla once (``make formal-solvers SOLVER_MODES="prove
cover"``). The covers of the seven files other than ``trie_view`` were
reached at the same steps as with yices, but that of
``policer_charge_stall`` took 1,023 s against 205 s, about half of it
writing the traces. In ``trie_view``, bitwuzla reached ``route`` at step 18
as yices does, but it was still writing the trace after 20 minutes, so the
run was stopped and ``refuse_repair`` and ``refuse_write`` were not run
with bitwuzla. The covers therefore stay out of the default.

The rows of ``host_cmd``, ``top_cmd_path``, ``top_epoch``, ``top_header``
and ``top_globals``, the proofs with a yices prove task among those run
again in the Formal table, were run on the current RTL: ``make
formal-solvers SOLVER_PROOFS="host_cmd top_cmd_path top_epoch top_header"``
and then ``make formal-solvers-slow SOLVER_SLOW_PROOFS=top_globals``, one
proof at a time at nice 10 on an otherwise idle machine. Their yices column
gives the task times of the Formal table's run (each task's elapsed time in
its log, the tasks of a file side by side), with the whole file as make
measured it in parentheses, and their bitwuzla column the task time that
``make formal-solvers`` reports. Most of the time of the ``top_*`` prove
tasks went into reading ``wg_top``, and their solver steps took 1 to 2 s
with either solver. The rows of ``epoch_flip``, ``frame_end_spill_free``
and the three view proofs of the stream units were run after per-stream
filtering and gating was added (``make formal-solvers`` with eight proofs,
on a machine loaded with other work), on earlier versions of the files named
in the Formal section, and were not run again (their files read none of the
changed files but ``wg_pkg.sv``). Their yices column gives the wall time of
the Formal table, with its load. The other rows were taken on the RTL of
release 1.0 and were not run again.

.. list-table::
   :header-rows: 1

   * - proof
     - tasks
     - yices
     - bitwuzla
   * - ``acl_view``
     - its single task
     - pass, 135 s (no cover task)
     - pass, 77 s
   * - ``calendar_wait``
     - ``prove``
     - pass, 13 s (247 s with the cover)
     - pass, 15 s
   * - ``epoch_flip``
     - ``prove``
     - pass, 12 s with the cover
     - pass, 1 s
   * - ``frame_end_spill_free``
     - ``prove``
     - pass, 567 s with the reach task
     - pass, 62 s
   * - ``host_cmd``
     - ``prove``
     - pass, 7 s (8 s with the cover)
     - pass, 3 s
   * - ``policer_charge_stall``
     - ``stall``, ``stall_small``
     - pass, 5 s and 7 s (217 s with the cover)
     - pass, 12 s and 12 s
   * - ``policer_view``
     - its single task
     - pass, 8 s (no cover task)
     - pass, 7 s
   * - ``top_cmd_path``
     - ``prove``
     - pass, 47 s (48 s with the cover)
     - pass, 20 s
   * - ``top_epoch``
     - ``prove``
     - pass, 52 s (105 s with the cover)
     - pass, 27 s
   * - ``top_header``
     - ``prove``
     - pass, 42 s (44 s with the cover)
     - pass, 19 s
   * - ``trie_view``
     - ``hold``, ``read``
     - pass, 24 s and 99 s (787 s with the three covers)
     - pass, 19 s and 45 s
   * - ``filter_view``
     - ``prove``
     - pass, 7 s with the cover
     - pass, 11 s
   * - ``gate_view``
     - ``bank``, ``touch``
     - pass, 60 s with the cover
     - pass, 40 s and 49 s
   * - ``meter_view``
     - ``prove``
     - pass, 41 s with the cover
     - pass, 40 s
   * - ``frame_end_spill_small``
     - ``free``
     - pass, 401 s (1,238 s with the abc pdr task ``wait``)
     - pass, 32 s
   * - ``policer_charge_rate``
     - ``rate``
     - pass, 832 s (833 s)
     - pass, 128 s
   * - ``top_globals``
     - ``prove``
     - pass, 232 s (269 s with the cover)
     - pass, 157 s

For the rows taken on the RTL of release 1.0, the yices column comes from
``make build/formal/<name>.status`` and the bitwuzla column from ``make
formal-solvers``, both on the same tree. Each ran with one solver process
at a time (``make -j1`` at nice 5) on a machine shared with other work,
with a load average of 12 to 21 on eight cores. A task's time is the sum of
the steps in its log (model build, basecase and induction), so waits for a
job slot are not counted, and the time in parentheses is the whole file as
make measured it. The two solvers agree on all fourteen proofs of ``make
formal``. The proofs of ``formal/slow`` but ``top_globals`` took their
yices column from ``make build/formal/<name>.status``, two solver processes
at a time beside hand-run copies on bitwuzla, and their bitwuzla column
from ``make formal-solvers-slow``, one proof at a time, at a load average
of about 14. The two solvers agree on all fourteen proofs.

Where both solvers prove a file, its proof in ``make formal`` keeps yices.
A proof on which they disagree, one proving and the other finding a
counterexample or giving no answer, counts as failed until its trace has
been explained.

Mutants
-------

Thirty one-line RTL mutants were drawn once across the units, half in
control logic, ten more from the policer, frame-end, rule-counter and
log units when they were built, one from the round-robin arbiter and
twelve from the units of per-stream filtering and gating. Nine more were
written by hand, each undoing one decision of the epoch protocol.
Seven of these run under the arm scenario that covers the decision, and the
two that the arm scenario does not reach run under the unit test
``epoch_ctrl``. Each is kept with the test that catches it in the table of
the document Mutants. ``make mutants`` applies each row to its own copy of the
tree and runs the row's test. It fails on every surviving row that is not
recorded as equivalent or waived, and on every row whose result differs
from the table. The table records 56 rows killed, four shown equivalent (two
with eqy, one with eqy and the proof ``policer_walk_drop``, one with the
proof ``gate_restart_endless``) and two waived, each with its reason.

Netlist checks
--------------

We check synthesis in two ways. Netlists are proved equal to their RTL by
the equivalence checker, and whole netlists of the top are simulated with
the ASAP7 cell models of the platform (timing off) and the fakeram models of
``dv/models``. The checker's job, options and libraries are described in
``tools/README.rst``. The macros are compared at their pins, and only a
proof counts. A run that ends without an answer, for example when its time
budget is spent, is a failure.

The whole netlist of the small and the large build is too large for one
proof, so we prove it in pieces:

* every unit instance of ``wg_top``, synthesized alone at the parameters
  that ``wg_top`` gives it, is proved equal to its RTL at those parameters.
  Instances with the same parameters would share one proof. Within a build
  every instance has parameters of its own (the five hashed tables and the
  Ethernet parsers differ in key and result widths or in ``Port``), and the
  four units without parameters (``wg_rst_sync``, ``wg_timebase``,
  ``wg_irq``, ``wg_log_master``) are proved once for both builds;
* the logic of ``wg_top`` between the units (the glue) is synthesized with
  every unit instance as a black box and proved equal to the RTL of
  ``wg_top`` with the same boxes, which are compared at their pins;
* the netlist of the whole top is the glue netlist with the unit netlists
  put in for the boxes. The step that writes it refuses a unit netlist
  whose ports differ from its box;
* the whole top is read once with a check that nothing but ports joins a
  unit to ``wg_top``, so that the units proved apart add up to the top.

Together these prove the composed netlist equal to the RTL of ``wg_top``.
The chain rests on the equivalence checker being sound at the pins that the
pieces share, and on a unit elaborated alone with the resolved parameter
values of its box being the unit that ``wg_top`` elaborates. Where the RTL
of a unit gives x, its netlist may give any value, and because the glue is
proved for any value at a box output, this composes as well. The flat
netlists of ``synth`` and ``gates-small-flat`` are optimized across the unit
borders and are not covered by the chain. They serve for the timing
estimate only.

The formal build (``Build = BUILD_FORMAL``) is proved in the same pieces
by ``eq-top-formal``. Its top is also synthesized flat
(``gates-formal-flat``), because the layout job ``top_formal`` takes the
whole top flat. That netlist is optimized across the unit borders, so only
a proof of the whole netlist in one job covers it (``eq-top-formal-flat``,
and ``eq-netlist EQ_UNIT=top_formal_flat`` for the routed one). A second
layout job, ``top_formal_hier``, takes the composed netlist of
``gates-formal`` and keeps every unit a module with the ports of its box.
``eq-top-netlist`` takes its routed netlist apart again into the top module
and one module for each box, refuses it if a module or a port differs from
the boxes, and proves every piece as ``eq-top-formal`` does. Unit output
bits that the routed top leaves unconnected are compared on neither side of
that unit's proof, because nothing reads them and the glue is proved for
every value at a box output.

.. list-table::
   :header-rows: 1

   * - check
     - make target
     - what passes
   * - equivalence, unit by unit
     - ``eq-units``
     - every job of ``synth-units``, and every other unit that ``wg_top``
       instantiates at its default parameters, proved equal to its RTL; the
       table goes to ``build/gates/eq_units.txt``
   * - equivalence, whole top, hierarchically
     - ``eq-top-small``, ``eq-top-large``, ``eq-top-formal``
     - every unit instance at the parameters of ``wg_top`` and the glue
       proved equal to their RTL, the netlist composed of them and the
       seam check clean; the table goes to ``build/gates/eq_top_<build>.txt``
   * - equivalence, formal build flat
     - ``eq-top-formal-flat``
     - the flat netlist of the formal build proved equal to its RTL in one
       job
   * - equivalence of another netlist
     - ``eq-netlist EQ_UNIT=<job> EQ_NETLIST=<file>``
     - a routed netlist proved equal to the RTL of its synthesis job
       (``EQ_UNIT=top_formal_flat`` for the formal build's flat top)
   * - equivalence of a routed netlist that kept its units
     - ``eq-top-netlist EQ_BUILD=formal EQ_NETLIST=<file>``
     - every unit module and the top module of the netlist proved equal to
       the RTL of its box and of the glue; the table goes to
       ``build/gates/netlists/top_formal_<netlist>.txt``
   * - ``top_smoke`` on a netlist
     - ``gate-sim-smoke`` (``GATE_BUILD``, ``GATE_NETLIST``)
     - the directed test passes unchanged on the netlist
   * - reset from X
     - ``gate-sim-reset`` (``GATE_BUILD``, ``GATE_NETLIST``)
     - ``tb_netlist_reset`` passes on the netlist

The netlist runs take the composed netlist of ``gates-small`` by default,
the formal build's with ``GATE_BUILD=formal``, and any netlist of that
build, a routed one for instance, with ``GATE_NETLIST``. Both benches and
the netlist reach ``wg_top`` through one bench module,
``dv/netlist/wg_top_bench.sv``, which wires every port to the signals of
``dv/netlist/wg_top_io.sv`` and the host interface. With ``WG_NETLIST``
defined it instantiates the netlist's ``wg_top``, which has no ``Build``
parameter, and a netlist of another build fails the run. ``top_smoke`` was
chosen because it reaches into the design by no hierarchical name. At the
formal build it loads the same policy and expects the arm-walk checksums of
``dv/unit/top_smoke/walk_smoke_formal.txt``, which
``dv/unit/top_smoke/gen_walk_formal.py`` writes with the walk model of
``dv/scripts`` at the formal sizes. The bench's delays at the formal
build are the specification's (128 and 192 cycles).

``tb_netlist_reset`` starts the netlist with every register and memory
unknown (four states, no random start). The reset input is unknown until
just before the first clock edge, then low for 16 cycles, then released.
Every other input is idle and known. During reset every ready and valid
output, ``desc_valid_o`` and ``irq_o`` must be low, and ``m_axi_bready_o``
known. From the first cycle after release, each of these must be known
(neither X nor Z) in every cycle, through the open cycle and 400 cycles
past it. The checked outputs are ``eth_tready_o``, ``can_ready_o``,
``desc_valid_o``, ``irq_o``, the AXI4-Lite ``awready``, ``wready``,
``bvalid``, ``arready`` and ``rvalid``, and the AXI4 master's ``awvalid``,
``wvalid`` and ``bready``. The bench fails if the ports have not opened
40,000 cycles after release. With the reset held unknown throughout, the
same bench reported 12,875 unknown values in 300 cycles, so it can fail.

What was run
------------

.. list-table::
   :header-rows: 1

   * - make target
     - result
   * - ``ci`` in a fresh clone of the release tree (through ``.ci/run``)
     - lint clean on 45 top and build pairs with Verilator and slang, the
       elaboration check clean on the same 45, the 22 proofs passed
       (``hash_view`` 722 s, ``trie_view`` 401 s with its new ``hit``
       cover, ``calendar_wait`` 370 s, ``policer_charge_stall`` 262 s,
       ``frame_end_spill_free`` and ``acl_lowest`` 221 s, ``acl_view``
       211 s, ``top_cmd_tables`` 205 s, ``log_master_order`` 163 s,
       ``release_once`` 144 s, ``top_epoch`` 124 s, ``top_header`` 83 s,
       ``rule_counters_once`` 80 s, ``frame_end_spill_wait`` 67 s,
       ``top_cmd_path`` 63 s, ``log_rec_once`` 45 s, ``host_cmd`` 25 s,
       ``policer_walk_drop`` 15 s, ``policer_view`` 12 s,
       ``rr_arbiter_bound`` 8 s, ``epoch_flip`` and ``rule_counters_stall``
       6 s, each with its cover task where it has one), 184 test runs
       passed and none failed (672 s), the 50 mutant rows passed (45
       killed, 3 equivalent, 2 waived, in 143 s), and coverage passed over
       183 Verilator runs (lines 98.7%, 2,247 of 2,277, branches 98.5%,
       2,420 of 2,457, 137 of 137 cover points; its runs took 1,611 s).
       The whole run took 3,167 s on eight cores shared with layout and
       equivalence runs. A second run after the last document changes
       passed the same checks in 2,827 s on eight otherwise idle cores
       (coverage runs 1,477 s)
   * - ``pnr`` on the release tree (``make -j3 pnr PNR_CORES=2``)
     - the 20 units, ``top_formal`` and ``top_formal_hier`` met, with every
       figure equal to the runs before to the last digit and the routed
       netlist check clean on all 22, and the 20 routed units proved equal
       to their RTL (see the layout notes)
   * - ``eq-top-netlist EQ_BUILD=formal EQ_SKIP=u_ipv6_label`` on the
       release layout of ``top_formal_hier``
     - the glue and 22 units proved equal, ``u_mac_label`` without an
       answer after 1,194 s, then proved in 252 s when run again alone
   * - ``synth`` on the release tree
     - large build, 520,395 cells and 427 macros, estimated slack +497 ps
       at 2.5 ns with synthesis aimed at 2.05 ns (before placement), in
       91 s
   * - ``gates-small-flat`` on the release tree
     - small build, 369,293 cells and 137 macros, estimated slack +501 ps
       at 2.5 ns, in 158 s
   * - ``synth`` on the current RTL
     - large build, 722,834 cells (178,698 of them registers) and 496
       macros, estimated slack +462.9 ps at 2.5 ns with synthesis aimed at
       2.05 ns (before placement), in 324 s
   * - ``gates-small-flat`` on the current RTL
     - small build, 491,789 cells (114,478 of them registers) and 186
       macros, estimated slack +533.6 ps at 2.5 ns, in 330 s beside the
       large build's synthesis
   * - ``model`` on the release tree
     - the epoch model (147,776 states, 7 s) and the hash-move model
       (2,821,320 states, 99 s) found no error, and each of the nine
       switched decisions gave its counterexample
   * - ``formal-solvers`` and ``formal-solvers-slow``
     - all fourteen proofs passed on bitwuzla as on yices (the Second
       solver table)
   * - ``build/formal/<name>.status`` for ``host_cmd``, ``release_once``,
       ``top_cmd_path``, ``top_epoch``, ``top_header`` and ``top_globals``
       on the current RTL, then ``formal-solvers`` with
       ``SOLVER_PROOFS="host_cmd top_cmd_path top_epoch top_header"`` and
       ``formal-solvers-slow`` with ``SOLVER_SLOW_PROOFS=top_globals``
     - all six passed, each with its cover task: ``host_cmd`` in 8 s,
       ``release_once`` in 55 s, ``top_cmd_path`` in 48 s, ``top_epoch`` in
       105 s, ``top_header`` in 44 s and ``top_globals`` in 269 s, two
       proofs at a time at nice 10 on an otherwise idle machine. The five
       prove tasks passed on bitwuzla as on yices, 3 s to 157 s each (the
       Formal and Second solver tables)
   * - ``test`` for ``hash_full`` (seeds 1 to 3)
     - passed in the simulator (26 to 30 s) and under Verilator without
       coverage (38 to 45 s). Each seed checks every key of three disjoint
       rated policies in both views of nine tables, the stream identity
       table of both builds among them
   * - ``build/formal/<name>.status`` for ``top_globals``,
       ``frame_end_spill_small`` and ``policer_charge_rate``
     - all three passed, each with its cover or reach task where it has
       one: ``top_globals`` in 1,687 s, ``frame_end_spill_small`` in
       1,724 s and ``policer_charge_rate`` in 1,841 s, run at the lowest
       priority beside a CI run. Alone they took 537 s, 581 s and 605 s
   * - ``build/formal/<name>.status`` for ``top_epoch``, ``top_header``,
       ``release_once`` and ``top_globals``, then the top-level tests
       ``top_e2e``, ``top_all_ports_act_small`` and ``top_reset`` with the
       new assertions of ``wg_top``
     - all four passed, each with its cover task: ``top_header`` in 61 s,
       ``release_once`` in 101 s, ``top_epoch`` in 135 s and ``top_globals``
       in 537 s, with at most two solver processes at once, on a machine
       shared with other work (load average about 30 on 8 cores). The nine
       test runs (seeds 1 to 3) passed. On a copy of the RTL with the FDB
       lookup's tag tied to 0, ``top_all_ports_act_small`` failed on
       ``FdbView_A``, and on copies with that tag taken from the dispatch
       cycle, a lost header's key kept, or shadow writes let through DRAIN,
       ``top_epoch``, ``top_header`` and ``top_globals`` failed
   * - ``vtest-top``
     - all 85 runs passed. The models were built one at a time with two
       compile jobs: the small build's shared model in 721 s (31 s to
       translate, 58 MB of C++), the large build's in 1,263 s (38 s, 68 MB)
       and the five directed ones in 827 s together. The runs took
       1,094 s two at a time. The run was made in two parts, the small
       build's tests and then the rest
   * - ``coverage`` (test step, then ``coverage-report``)
     - 64 tests, 157 runs passed under Verilator with coverage; lines
       98.7%, branches 98.5%, 134 of 135 cover points hit (see Coverage)
   * - ``coverage`` over every test but ``top_smoke``
     - 71 tests, 170 runs passed under Verilator with coverage; lines
       98.7%, branches 98.5%, 135 of 135 cover points hit, in 3,225 s with
       three jobs on a machine shared with other work (see Coverage)

   * - ``gates-small-flat``
     - small build, 367,895 cells and 137 macros, estimated slack +474 ps
       at 2.5 ns, in 137 s (run as ``gates-small`` before the netlist was
       composed of its units)
   * - ``gates-small``
     - the small build's netlist composed of the glue (5 cells, 26 boxes)
       and 26 unit netlists, 413,691 cells with 137 macros (413,976 after
       the failed-FCS close)
   * - ``gate-sim-reset``
     - passed on the composed small netlist in 53 s. The ports opened
       8,195 cycles after release, and the controls were known in all
       8,595 cycles checked
   * - ``gate-sim-smoke``
     - ``top_smoke`` passed on the composed small netlist in 273 s, and in
       77 s after the failed-FCS close (``gate-sim-reset`` then 20 s)
   * - ``eq-units``
     - all 21 jobs proved equal, from 5 cells in 1 s (``wg_rst_sync``) to
       109,164 cells in 43 s (``wg_calendar``); the longest took 68 s
       (``wg_hash_table_k128``, 80 macros compared at their pins)
   * - ``eq-netlist``
     - the routed netlists of nine units from the layout flow under
       development (``wg_can_keygen``, ``wg_timebase``, ``wg_lookup_ctl``,
       ``wg_host_regs``, ``wg_release``, ``wg_hash_table_k35``,
       ``wg_epoch_ctrl``, ``wg_eth_parser``, ``wg_resolve``) proved equal.
       A copy of the ``wg_epoch_ctrl`` netlist with one AND gate turned
       into an OR gate was found not equivalent
   * - ``eq-top-small``
     - all 27 rows proved equal: the 26 unit instances at the small
       build's parameters, from 5 cells in 4 s (``wg_rst_sync``) to 51,555
       cells in 51 s (``wg_calendar``), the longest 177 s
       (``u_ipv6_label``, 43,734 cells), and the glue in 10 s; 1,190 s of
       proofs in all, on a machine shared with other work. Before, the flat
       netlist had ended without an answer after 1,800 s
       with about 11 GB in use. A copy of the glue netlist with the log
       master's enable wired to its ring-clear net was found not
       equivalent in 18 s, and a unit netlist with one input bit fewer than
       its box was refused when the netlist was put together
   * - ``gates-large``
     - the large build's netlist composed of the glue (7 cells, 32 boxes)
       and 32 unit netlists, 606,564 cells with 427 macros (609,094 after
       the failed-FCS close)
   * - ``eq-top-large``
     - all 33 rows proved equal: the 32 unit instances at the large
       build's parameters, from 5 cells (``wg_rst_sync``) to 109,164 cells
       in 74 s (``wg_calendar``), the longest 95 s (``u_ipv6_label``),
       and the glue in 6 s; 687 s of proofs in all. The four units without
       parameters were proved once, in the small build's run, and count in
       both tables. Before, the flat netlist had ended without an answer
       after 1,800 s
   * - ``eq-top-small`` and ``eq-top-large`` after the failed-FCS close
     - all 27 and all 33 rows proved equal again, 1 to 66 s and 1 to 79 s
       each, the glue included
   * - ``gates-formal-flat``
     - formal build flat, 341,949 cells and 17 macros, in 878 s on one
       thread on a machine loaded by a CI run. It is the netlist that the
       layout job ``top_formal`` takes
   * - ``gates-formal``
     - the formal build's netlist composed of the glue (5 cells, 24 boxes)
       and 24 unit netlists, 362,875 cells with 17 macros. The 24 unit
       syntheses took 1,008 s in all, two at a time
   * - ``eq-top-formal``
     - all 25 rows proved equal on the RTL of release 1.0: the 24 unit
       instances at the formal build's parameters, from 5 cells in 3 s
       (``wg_rst_sync``) to 57,874 cells in 337 s (``u_ipv6_label``), and
       the glue in 5 s; 1,476 s of proofs in all, one at a time with two
       threads each, on a loaded machine. The seam check was clean. Before,
       the flat netlist had ended without an answer after 1,800 s
   * - ``gate-sim-reset GATE_BUILD=formal``, ``gate-sim-smoke
       GATE_BUILD=formal``
     - both passed on the composed netlist of the RTL of release 1.0, the
       reset bench in 21 s and ``top_smoke`` in 237 s. The ports opened 259
       cycles after release, and the controls were known in all 659
       cycles checked. The same two runs on the flat netlist
       (``GATE_NETLIST=build/gates/top_formal_flat/wg_top.v``) passed in
       30 s and 291 s with the same cycle counts
   * - the same two runs on the routed netlist of ``top_formal``
       (``GATE_NETLIST=build/pnr/top_formal/results/asap7/top_formal/base/6_final.v``)
     - both passed on the RTL of release 1.0, the reset bench in 54 s and
       ``top_smoke`` in 198 s, with the same cycle counts
   * - ``eq-netlist EQ_UNIT=top_formal_flat`` on the routed netlist of
       ``top_formal`` (``EQ_BUDGET=3600 EQ_RSS_GB=12 EQ_THREADS=1``)
     - no answer after 3,056 s, when the memory budget of 12 GB ran out
       (exit 2). This is a failure
   * - ``eq-top-netlist EQ_BUILD=formal`` on the routed netlist of
       ``top_formal_hier`` (``EQ_JOBS=2 EQ_THREADS=1``)
     - not closed, a failure. 23 of the 24 unit modules were proved equal
       to their RTL, 1 s to 288 s each, the three label tables and the
       resolve unit with the output bits that the routed top leaves
       unconnected left off both sides. ``u_ipv6_label`` (64,162 cells)
       ended without an answer after 471 s (exit 2), and the glue was
       refused (exit 3), because ``dec_i[206]`` of three units hangs on a
       net that no cell drives (see Layout). The run took 745 s
   * - the same two netlist runs on the routed netlist of
       ``top_formal_hier``
     - both passed, the reset bench in 9 s and ``top_smoke`` in 51 s, with
       the same cycle counts
   * - ``pnr``, an earlier run
     - the whole top of the formal build (341,949 cells after synthesis)
       and all 20 clocked units of ``synth-units`` routed with every net
       wired, no design rule fault and no negative slack at WC and BC, with
       every port timed from the first register of the job's own clock tree
       (Layout). Worst setup +335.0 ps at WC (trie), worst hold +2.0 ps at
       BC (policer). The top took 4,094 s on two cores and the units
       10,289 s in all. ``pnr-eq`` proved the routed netlists of all 20
       units equal to their RTL, 6 s to 105 s each. The top is checked by
       the rows above
   * - ``eq-top-formal`` on the current RTL
     - all 30 rows proved equal, 1 to 156 s each: the 29 unit instances
       at the formal build's parameters, from 5 cells (``wg_rst_sync``) to
       57,874 cells (``u_ipv6_label``, the longest), and the glue (6 cells
       and 29 boxes) in 4 s; 827 s of proofs in all, one at a time with two
       threads each, beside a layout run and other work. The seam check
       was clean. The 29 unit syntheses took 192 s in all, and the
       composed netlist holds 482,649 cells with 17 macros
   * - ``gate-sim-smoke`` and ``gate-sim-reset`` with ``GATE_BUILD=formal``
       on the current RTL
     - both passed on the composed netlist, ``top_smoke`` in 171 s and the
       reset bench in 22 s. The ports opened 259 cycles after release, and
       the controls were known in all 659 cycles checked
   * - ``gate-sim-smoke`` and ``gate-sim-reset`` with ``GATE_BUILD=small``
       on the current RTL
     - both passed on the small build's composed netlist (the glue with 31
       unit netlists, 539,640 cells with 186 macros), ``top_smoke`` in
       177 s and the reset bench in 45 s. The ports opened 8,195 cycles
       after release, and the controls were known in all 8,595 cycles
       checked

The netlist rows that do not name the current RTL were run on the RTL of
release 1.0 or on a tree before it, the ``eq-netlist`` row before the
round-robin arbiter and the trie package were added.

Not run: ``vtest-top`` after the arm scenarios moved into the harness (its
tests but ``top_smoke`` ran in the coverage run above, on the same models),
and ``formal-slow`` as one target. Its eight proofs were run one at a time
as ``make build/formal/<name>.status``, the three with a yices prove task
again on the release tree (Second solver), and ``top_globals`` once more on
the current RTL. The equivalence of the formal build's routed top was run
in both forms above and did not close.

