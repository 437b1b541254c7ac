  // OVERSIZE FRAMES AND END VERDICTS
  // Every port sends frames of 64 to 1,522 bytes into one filter whose maximum length lies
  // one byte below, at or above one of the frame sizes. Some frame ends fail their FCS,
  // some are muted and some repeated, so verdicts also follow closes and orphans.

  localparam int OversizeSizes[4] = '{200, 600, 1000, 1522};

  task automatic oversize_setup(ref int limits[$]);
    method_put(32'hAAAA_AAAA);
    limits.delete();
    for (int p = 0; p < NumEth; p++) begin
      filter_cfg_t f = filter_of(-1, -1);
      int size = OversizeSizes[p%4];
      f.max_sdu_en = (p != 3);
      f.max_sdu = 16'(size - 1 + (p / 4 + p) % 3);
      f.block_oversize = (p % 3 == 2);
      if (p == 1) f.max_sdu = 16'(63);
      limits.push_back(int'(f.max_sdu));
      filter_put(p, f);
      for (int src = 0; src < 4; src++) begin
        for (int v = 0; v < 3; v++) begin
          ident_put(p, METHOD_SOURCE, (v == 0) ? 12'd0 : ((v == 1) ? 12'd10 : 12'd20),
                    48'h0252_0000_0000 | 48'(src), p);
        end
      end
    end
  endtask

  task automatic scenario_stream_oversize();
    int limits[$];
    int pool[$];
    stream_bring_up();
    foreach (frames[i]) pool.push_back(i);
    for (int p = 0; p < NumEth; p++) port_pool[p] = pool;
    traffic_on = 1;
    stream_acl(1);
    oversize_setup(limits);
    stream_arm(1);
    irq_stream_check("after the activation");
    fcs_bad_percent = 8;
    run_until(cycle + longint'(traffic_cycles) / 2);
    for (int p = 0; p < NumEth; p++) begin
      fe_mute[p] = 1;
      fe_dup_gap[p] = 3 + $urandom_range(40);
    end
    run_until(cycle + longint'(traffic_cycles) / 2);
    fcs_bad_percent = 0;
    stream_finish("oversize");
    irq_stream_check("end");
    $display("oversize: maximum lengths %p", limits);
    if (end_discards == 0) fail("no frame end was discarded");
  endtask
