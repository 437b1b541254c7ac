  // FULL VIEWS
  // Each view takes a whole rated policy of PolicyEntries fresh keys while
  // the other view holds another one, as a policy change does. Policies are
  // numbered in the order they are loaded and never share a key.

  localparam int unsigned PolicyEntries = (RatedSet != 0) ? RatedSet : RatedEntries / 2;
  localparam int unsigned Policies = 3;

  key_t policy_keys[Policies][$];
  res_t policy_res[Policies][key_t];
  int view_policy[2] = '{-1, -1};  // policy held by each view, or none
  int unsigned views_checked = 0;

  function automatic bit drawn_before(key_t key);
    for (int unsigned policy = 0; policy < Policies; policy++) begin
      if (policy_res[policy].exists(key)) return 1'b1;
    end
    return model_has(key);
  endfunction

  function automatic int unsigned view_size(bit view);
    return view ? view1.size() : view0.size();
  endfunction

  // Label tables refuse a label of 0, so no policy holds a zero result.
  function automatic res_t policy_result();
    res_t result;
    do result = random_result(); while (result == '0);
    return result;
  endfunction

  // Every insert must answer ST_OK. A full answer is checked against the
  // slots it names and counted, and the policy goes on loading so that the
  // failure reports how much of it fitted.
  task automatic load_policy(int unsigned policy);
    tbl_status_e status;
    int unsigned failures;
    string first_failure;
    bit shadow;
    shadow = !epoch;
    if (view_policy[shadow] >= 0) fail($sformatf("view %0b still holds policy %0d", shadow,
                                                 view_policy[shadow]));
    if (view_size(shadow) != 0) fail($sformatf("view %0b not empty before policy %0d", shadow,
                                               policy));
    view_policy[shadow] = int'(policy);
    failures = 0;
    for (int unsigned count = 0; count < PolicyEntries; count++) begin
      key_t key;
      res_t result;
      do key = random_key(); while (drawn_before(key));
      result = policy_result();
      policy_res[policy][key] = result;
      insert_fresh(key, result, status);
      if (status == ST_OK) begin
        policy_keys[policy].push_back(key);
      end else if (status == ST_FULL) begin
        check_full(key);
        policy_res[policy].delete(key);
        if (failures == 0) begin
          first_failure = $sformatf(
              "insert %0d (key %0h) answered ST_FULL with %0d entries in view %0b and %0d in view %0b",
              count, key, view_size(shadow), shadow, view_size(!shadow), !shadow);
        end
        failures++;
      end else begin
        fail($sformatf("policy %0d insert %0d (key %0h) answered %s", policy, count, key,
                       status.name()));
      end
    end
    if (failures != 0) begin
      fail($sformatf("policy %0d into view %0b: %0d of %0d inserts failed, first %s", policy,
                     shadow, failures, PolicyEntries, first_failure));
    end
    $display("%s: policy %0d loaded into view %0b, %0d searches and %0d moves so far, longest path %0d kicks",
             Name, policy, shadow, searches, moves, max_kicks);
  endtask

  task automatic drop_policy(int unsigned policy);
    bit shadow;
    shadow = !epoch;
    if (view_policy[shadow] != int'(policy)) fail($sformatf("policy %0d not in the shadow", policy));
    for (int unsigned index = 0; index < policy_keys[policy].size(); index++) begin
      do_delete(policy_keys[policy][index]);
    end
    if (view_size(shadow) != 0) fail($sformatf("view %0b not empty after its deletes", shadow));
    view_policy[shadow] = -1;
  endtask

  // Stash entries in use, as the last full scan read them
  function automatic int unsigned stash_used();
    int unsigned used;
    used = 0;
    for (int unsigned entry = 0; entry < 4; entry++) begin
      if (image_bits[RamSlots+entry] != 2'b00) used++;
    end
    return used;
  endfunction

  // Walk of the shadow against the model, then the flip at a falling edge
  task automatic activate();
    check_walk(1'b0);
    @(negedge clk);
    epoch = !epoch;
  endtask

  // MODEL AGAINST POLICIES

  function automatic void check_model();
    for (int unsigned view = 0; view < 2; view++) begin
      int policy;
      policy = view_policy[view];
      if (policy < 0) begin
        if (view_size(1'(view)) != 0) fail($sformatf("model view %0d holds stray keys", view));
        continue;
      end
      if (view_size(1'(view)) != policy_keys[policy].size()) begin
        fail($sformatf("model view %0d holds %0d keys, policy %0d has %0d", view,
                       view_size(1'(view)), policy, policy_keys[policy].size()));
      end
      for (int unsigned index = 0; index < policy_keys[policy].size(); index++) begin
        res_t result;
        key_t key;
        key = policy_keys[policy][index];
        if (!model_get(1'(view), key, result) || result != policy_res[policy][key]) begin
          fail($sformatf("model view %0d lost key %0h of policy %0d", view, key, policy));
        end
      end
    end
  endfunction

  // VIEW LOOKUPS
  // Every key of every policy loaded so far is looked up in both views, three
  // lookups in four cycles. A view hits exactly the keys of its own policy,
  // and the keys of a deleted policy miss in both.

  task automatic check_views(string when);
    int unsigned issued;
    lkp_mode = LKP_OFF;
    wait_cycles(2 * HashLat);
    check_model();
    issued = 0;
    for (int unsigned policy = 0; policy < Policies; policy++) begin
      for (int unsigned index = 0; index < policy_keys[policy].size(); index++) begin
        key_t key;
        key = policy_keys[policy][index];
        for (int unsigned view = 0; view < 2; view++) begin
          bit own;
          own = view_policy[view] == int'(policy);
          @(negedge clk);
          if (issued % 3 == 2) @(negedge clk);
          directed_lookup_start(key, 1'(view), own, own ? policy_res[policy][key] : '0, 1'b0);
          issued++;
        end
      end
    end
    wait_cycles(HashLat + 2);
    if (pending.size() != 0) fail("view lookups left without result");
    views_checked += issued;
    $display("%s: %s, %0d lookups of both views checked", Name, when, issued);
    lkp_mode = LKP_SLOT;
  endtask

  // SEQUENCE OF POLICIES

  task automatic full_cases();
    lkp_mode = LKP_SLOT;
    track_paths = 1'b1;
    presence_on = 1'b1;

    // First policy into an empty table
    load_policy(0);
    check_views("first policy in the shadow");
    activate();

    // Second policy beside the active first
    load_policy(1);
    check_views("second policy beside the first");
    full_scan();
    $display("%s: second policy beside the first, %0d stash entries in use", Name, stash_used());
    activate();
    check_views("second policy active");

    // Third policy in place of the first
    drop_policy(0);
    check_views("first policy deleted");
    load_policy(2);
    check_views("third policy beside the second");
    full_scan();
    $display("%s: third policy beside the second, %0d stash entries in use", Name, stash_used());
    activate();
    check_views("third policy active");

    lkp_mode = LKP_OFF;
    wait_cycles(2 * HashLat);
    track_paths = 1'b0;
    presence_on = 1'b0;
    if (accepted != responses) fail("commands and responses differ");
    $display("%s: %0d entries a view, %0d commands, %0d lookups checked (%0d of whole views), %0d searches, %0d moves, longest path %0d kicks, %0d presence checks",
             Name, PolicyEntries, commands_done, checked_lookups, views_checked, searches, moves,
             max_kicks, presence_checks);
  endtask
