// Reference model of the event log records, the log ring and the interrupt status.
package wg_ref_log_pkg;
  import wg_pkg::*;

  localparam int unsigned LogFifoDepth = 16;
  localparam int unsigned LogMaxOutstanding = 4;
  localparam int unsigned LogRecordBytes = 32;
  localparam int unsigned LogMaxSize = 65536;

  // RECORD CONTENT

  // Cause of the record a descriptor makes, 0 for none. An overrun descriptor also
  // carries reason.safe for its safe action, so its own cause is tested first.
  function automatic int unsigned decision_cause(desc_t desc);
    if (desc.reason.overrun) return LOG_OVERRUN;
    if (desc.reason.safe) return LOG_SAFE;
    if (desc.reason.policer_exceed) return LOG_EXCEED;
    if (!desc.permit && desc.log) return LOG_DENY;
    return 0;
  endfunction

  function automatic logic [7:0] record_flags(desc_t desc);
    logic [7:0] flags = '0;
    flags[0] = desc.epoch;
    flags[1] = desc.permit;
    flags[2] = desc.rule_hit;
    flags[3] = desc.reason.safe;
    flags[4] = desc.reason.policer_exceed;
    flags[5] = desc.reason.no_match;
    return flags;
  endfunction

  // Record of a decision; the time is filled in by whoever knows the window
  function automatic log_record_t decision_record(int port, desc_t desc, acl_key_t key,
                                                  action_t action);
    log_record_t rec = '0;
    rec.cause = log_cause_e'(decision_cause(desc));
    rec.port = 8'(port);
    rec.rule = desc.rule;
    rec.flags = record_flags(desc);
    rec.key = key.bits;
    rec.action = action;
    return rec;
  endfunction

  function automatic log_record_t lost_record(int port);
    log_record_t rec = '0;
    rec.cause = LOG_LOST;
    rec.port  = 8'(port);
    return rec;
  endfunction

  function automatic log_record_t ue_record(int table_id, int target, int index);
    log_record_t rec = '0;
    rec.cause = LOG_UE;
    rec.key[7:0] = 8'(table_id);
    rec.key[15:8] = 8'(target);
    rec.key[31:16] = 16'(index);
    return rec;
  endfunction

  function automatic string record_text(log_record_t rec);
    return $sformatf(
        "cause %0d port %0d rule %0d flags %b action %h key %h time %0d",
        rec.cause,
        rec.port,
        rec.rule,
        rec.flags,
        rec.action,
        rec.key,
        rec.time_ns
    );
  endfunction

  // Equal in every byte but the time
  function automatic bit same_content(log_record_t a, log_record_t b, bit with_key);
    if (a.cause != b.cause || a.port != b.port || a.rule != b.rule) return 0;
    if (a.flags != b.flags || a.action != b.action) return 0;
    return !with_key || a.key == b.key;
  endfunction

  // EXPECTED RECORD

  class LogExpect;
    log_record_t rec;
    bit with_key;
    longint event_cycle;  // the record exists if ENABLE is 1 in this cycle
    longint unsigned time_first;  // bounds of the time field
    longint unsigned time_last;
    bit maybe;  // ENABLE changed in the window, so the record may not exist
    bit matched;
    bit settled;  // counted by an earlier LOG_OVF check
  endclass

  // RING

  class LogRing;
    bit [63:0] base;
    int size = 0;
    int head = 0;
    int tail = 0;
    int outstanding = 0;

    // Full when one more write would make the head, outstanding writes counted, meet the tail
    function bit full();
      if (size < 2) return 1;
      return (head + outstanding + 1) % size == tail;
    endfunction

    function bit [63:0] address(int index);
      return base + 64'(LogRecordBytes) * 64'(index);
    endfunction

    // Address of the next write the master issues
    function bit [63:0] next_address();
      return address((head + outstanding) % size);
    endfunction

    function void set_size(int records);
      size = records;
      head = 0;
      tail = 0;
    endfunction

    function void advance();
      head = (head + 1) % size;
    endfunction

  endclass

  // LOG REGISTER RULES

  // SLVERR rules of the ring registers
  function automatic bit size_ok(longint records);
    return records >= 2 && records <= LogMaxSize;
  endfunction

  function automatic bit tail_ok(longint tail, int size);
    return tail < size;
  endfunction

  // INTERRUPTS

  function automatic logic [NumIrq-1:0] irq_lines(logic [NumIrq-1:0] status,
                                                  logic [NumIrq-1:0] enable);
    return status & enable;
  endfunction

endpackage
