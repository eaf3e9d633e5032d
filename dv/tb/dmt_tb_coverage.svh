// Covergroup bins are counted by Verilator, which reports no coverage figure for them, so
// every bin is also kept in a hit table here. The first hit of a bin is printed at once as
// "COVER <bin>", because a test that stops early must still leave its bins in the log.
class dmt_coverage;
  dmt_model model;
  longint now;
  int unsigned hits[string];

  // route deletes are checked for covered routes only while the table is this small
  int route_scan_limit;

  // ABORT commands taken while a route operation of their bundle was outstanding
  bit abort_behind_route[int];

  covergroup commit_cover with function sample (int offset, bit changed);
    offset_point: coverpoint offset {bins cycle[] = {[-2 : 6]};}
    changed_point: coverpoint changed;
    offset_changed: cross offset_point, changed_point;
  endgroup

  covergroup walk_cover with function sample (int source, bit entry, int target);
    source_point: coverpoint source {bins table_index[] = {[0 : 5]};}
    entry_point: coverpoint entry {bins policy = {0}; bins entry = {1};}
    target_point: coverpoint target {bins table_index[] = {[1 : 5]}; bins finish = {7};}
    entry_target: cross entry_point, target_point;
  endgroup

  covergroup decision_cover with function sample (int deciding, int outcome);
    deciding_point: coverpoint deciding {bins table_index[] = {[0 : 5]};}
    outcome_point: coverpoint outcome {
      bins hit = {0}; bins drop = {1}; bins finish = {2}; bins punt = {3};
    }
    deciding_outcome: cross deciding_point, outcome_point;
  endgroup

  covergroup acl_cover with function sample (int table_index, int matching, int decided);
    table_point: coverpoint table_index {bins ingress = {1}; bins egress = {5};}
    matching_point: coverpoint matching {bins one = {1}; bins two = {2}; bins more = {[3 : 8]};}
    decided_point: coverpoint decided {
      bins single = {0}; bins by_priority = {1}; bins by_rule_id = {2}; bins by_mask = {3};
    }
  endgroup

  covergroup route_cover with function sample (int family, int length);
    family_point: coverpoint family {bins ipv4 = {0}; bins ipv6 = {1};}
    length_point: coverpoint length {
      bins zero = {0};
      bins from_1 = {[1 : 8]};
      bins from_9 = {[9 : 16]};
      bins from_17 = {[17 : 24]};
      bins from_25 = {[25 : 32]};
      bins from_33 = {[33 : 40]};
      bins from_41 = {[41 : 48]};
      bins from_49 = {[49 : 56]};
      bins from_57 = {[57 : 64]};
    }
    family_length: cross family_point, length_point;
  endgroup

  covergroup table_cover with function sample (int table_index, int level, int stash);
    table_point: coverpoint table_index {bins table_index[] = {0, 1, 2, 4, 5};}
    level_point: coverpoint level {bins level[] = {[0 : 4]};}
    stash_point: coverpoint stash {bins none = {0}; bins some = {[1 : 15]}; bins full = {16};}
  endgroup

  covergroup command_cover with function sample (int status, int ending);
    status_point: coverpoint status {bins status_code[] = {[0 : 9]};}
    ending_point: coverpoint ending {
      bins none = {0};
      bins commit = {1};
      bins abort = {2};
      bins failed_commit = {3};
      bins failed_abort = {4};
    }
  endgroup

  function new(dmt_model model);
    this.model = model;
    route_scan_limit = 256;
    commit_cover = new();
    walk_cover = new();
    decision_cover = new();
    acl_cover = new();
    route_cover = new();
    table_cover = new();
    command_cover = new();
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) begin
      hits[name] = 0;
      $display("COVER %s first hit at cycle %0d", name, now);
    end
    hits[name]++;
  endfunction

  // Names are built by if and case, because Verilator pads a string literal chosen by ?: to the
  // width of the longer one.
  static function string length_group(int family, int length);
    string name = "route_ipv4";
    int low;
    if (family == 1) name = "route_ipv6";
    if (length == 0) return {name, ".length_0"};
    low = 8 * ((length - 1) / 8) + 1;
    return $sformatf("%s.length_%0d_%0d", name, low, low + 7);
  endfunction

  // keys near a commit

  function void commit_offset(int offset, bit changed);
    commit_cover.sample(offset, changed);
    if (!changed) return;
    if (offset < 0) hit($sformatf("commit_offset.t_minus_%0d", -offset));
    else if (offset == 0) hit("commit_offset.t");
    else hit($sformatf("commit_offset.t_plus_%0d", offset));
  endfunction

  // checked results

  function void goto_taken(int source, bit entry, int target);
    string name = "goto.policy";
    walk_cover.sample(source, entry, target);
    if (entry) name = "goto.entry";
    if (target == int'(TABLE_END)) hit({name, "_end"});
    else hit($sformatf("%s_t%0d", name, target));
    if (target != int'(TABLE_END) && target > source + 1) hit({name, "_skip"});
  endfunction

  function void result(dmt_result expected, hv_t hv, int e);
    dmt_policy_set policies = model.policy_history[e];
    int deciding = int'(expected.deciding_table);
    int previous = -1;
    int outcome;

    // misses and gotos along the walk
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      if (!expected.executed[t]) continue;
      if (previous >= 0) goto_taken(previous, expected.hit[previous], t);
      if (!expected.hit[t]) begin
        case (policies.policy[t].kind)
          MISS_DROP: hit("miss_policy.drop");
          MISS_PUNT: hit("miss_policy.punt");
          default: hit("miss_policy.goto");
        endcase
      end
      previous = t;
    end

    // what ended the packet
    if (expected.hit[deciding]) outcome = 0;
    else if (policies.policy[deciding].kind == MISS_DROP) outcome = 1;
    else if (policies.policy[deciding].kind == MISS_PUNT) outcome = 3;
    else outcome = 2;
    decision_cover.sample(deciding, outcome);
    case (outcome)
      0: hit("decision.entry");
      1: hit("decision.policy_drop");
      2: hit("decision.policy_goto");
      default: hit("decision.policy_punt");
    endcase
    if (outcome == 0 || outcome == 2) goto_taken(deciding, outcome == 0, int'(TABLE_END));

    if (expected.hit[1] || expected.hit[3] || expected.hit[5]) rule_walk(expected, hv, e);
  endfunction

  // Repeats the walk of a result that hit an ACL or the route table, looking up only the
  // tables that hit, because the winner of those tables is not part of the result.
  function void rule_walk(dmt_result expected, hv_t hv, int e);
    metadata_t metadata = hv[META_W-1:0];
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      key_t key;
      dmt_rule rule;
      if (!expected.executed[t] || !expected.hit[t]) continue;
      key  = model.build_key(t, hv, metadata);
      rule = model.lookup(t, key, e);
      if (rule == null) return;
      if (TABLE_KIND[t] == KIND_ACL) acl_winner(t, key, e, rule);
      if (TABLE_KIND[t] == KIND_LPM) begin
        route_cover.sample(rule.family, rule.length);
        hit(length_group(rule.family, rule.length));
      end
      metadata = (metadata & ~rule.meta_mask) | (rule.meta_value & rule.meta_mask);
    end
  endfunction

  // what set the winner apart from the best of the other matching rules
  function void acl_winner(int t, key_t key, int e, dmt_rule winner);
    dmt_rule runner_up;
    int matching = 0;
    int decided;
    for (int m = 0; m < int'(ACL_MASKS); m++) begin
      logic [ACL_KEY_W-1:0] masked = key[ACL_KEY_W-1:0] & model.acl_mask[t==1?0 : 1][m];
      dmt_rule rule = model.store[t].get($sformatf("a%0d_%h", m, masked), e);
      if (rule == null) continue;
      matching++;
      if (rule == winner) continue;
      if (runner_up == null || rule.priority_value > runner_up.priority_value ||
          (rule.priority_value == runner_up.priority_value &&
           (rule.rule_id < runner_up.rule_id ||
            (rule.rule_id == runner_up.rule_id && rule.mask_index < runner_up.mask_index))))
        runner_up = rule;
    end
    if (runner_up == null) decided = 0;
    else if (runner_up.priority_value != winner.priority_value) decided = 1;
    else if (runner_up.rule_id != winner.rule_id) decided = 2;
    else decided = 3;
    acl_cover.sample(t, matching, decided);
    case (decided)
      0: hit("acl_winner.single");
      1: hit("acl_winner.priority");
      2: hit("acl_winner.rule_id");
      default: hit("acl_winner.mask_index");
    endcase
  endfunction

  // register reads

  function void register_read(logic [15:0] address, logic [31:0] data);
    int offset = int'({address[15:2], 2'b00});
    int t = (offset - 'h200) / 16;
    int level;
    string name = "stash.exact";
    if (offset < 'h200 || offset >= 'h260 || t == 3) return;
    if (offset[3:0] == 4'h4) begin
      int used = int'(data[4:0]);
      table_cover.sample(t, -1, used);
      if (TABLE_KIND[t] == KIND_ACL) name = "stash.acl";
      if (used == 0) hit({name, "_empty"});
      else if (used < 16) hit({name, "_used"});
      else hit({name, "_full"});
    end else if (offset[3:0] == 4'h0 && TABLE_KIND[t] == KIND_EXACT) begin
      int used = int'(data[15:0]);
      if (used == 0) level = 0;
      else if (used < model.bank_slots[t] / 2) level = 1;
      else if (used < model.fill_threshold[t]) level = 2;
      else if (used < model.admission_limit[t]) level = 3;
      else level = 4;
      table_cover.sample(t, level, -1);
      case (level)
        0: hit("occupancy.empty");
        1: hit("occupancy.below_half");
        2: hit("occupancy.below_fill");
        3: hit("occupancy.fill");
        default: hit("occupancy.at_limit");
      endcase
    end
  endfunction

  // commands

  function void command_accepted(dmt_command command, dmt_command outstanding[$]);
    if (command.opcode() != OP_BUNDLE_ABORT) return;
    foreach (outstanding[i]) begin
      if (outstanding[i].opcode() == OP_ROUTE_ADD || outstanding[i].opcode() == OP_ROUTE_DELETE)
        abort_behind_route[command.serial] = 1'b1;
    end
  endfunction

  // a route longer than the deleted one under its prefix, in the bundle's new set
  function bit route_covers(dmt_rule deleted);
    dmt_rule candidates[$];
    int limit = deleted.family == 1 ? 64 : 32;
    if (deleted.length >= limit || model.store[3].count() > route_scan_limit) return 1'b0;
    foreach (model.store[3].committed[id])
    if (!model.bundle_change[3].rule.exists(id)) candidates.push_back(model.store[3].committed[id]);
    foreach (model.bundle_change[3].rule[id])
    if (model.bundle_change[3].rule[id] != null)
      candidates.push_back(model.bundle_change[3].rule[id]);
    foreach (candidates[i]) begin
      dmt_rule route = candidates[i];
      if (route.vrf == deleted.vrf && route.family == deleted.family &&
          route.length > deleted.length &&
          prefix_trim(route.prefix, deleted.length) == deleted.prefix)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // called before the model applies the completion, with the observed status
  function void completion(dmt_command command, logic [7:0] status);
    logic [7:0] op = command.opcode();
    int t = command.table_index();
    int ending = 0;
    bit ok = status == STATUS_OK;
    bit bundle_open = model.state == BUNDLE_OPEN;

    if (op == OP_BUNDLE_COMMIT && ok) ending = 1;
    else if (op == OP_BUNDLE_ABORT && ok && bundle_open) ending = 2;
    else if (op == OP_BUNDLE_COMMIT && status == STATUS_BUNDLE_FAILED) ending = 3;
    else if (op == OP_BUNDLE_ABORT && ok && model.state == BUNDLE_FAILED) ending = 4;
    command_cover.sample(int'(status), ending);
    if (status <= STATUS_BAD_STATE) hit($sformatf("status.%s", status_name(status).tolower()));
    case (ending)
      1: hit("bundle_end.commit");
      2: hit("bundle_end.abort");
      3: hit("bundle_end.failed_commit");
      4: hit("bundle_end.failed_abort");
      default: ;
    endcase

    // aborts of bundles that changed the route table
    if (op == OP_BUNDLE_ABORT && ok && abort_behind_route.exists(command.serial))
      hit("route_abort.behind_operation");
    if (op == OP_BUNDLE_ABORT && ok && model.bundle_route_ops > 0) hit("route_abort.after_changes");
    if (op == OP_BUNDLE_ABORT) abort_behind_route.delete(command.serial);

    if (!ok || !bundle_open) begin
      if (op == OP_EM_ADD && status == STATUS_TABLE_FULL && bundle_open &&
          model.slots_used(t) < model.admission_limit[t])
        hit("exact_add.full_below_limit");
      return;
    end

    // edits of one key within a bundle
    if (op == OP_EM_ADD || op == OP_EM_DELETE || op == OP_ACL_ADD || op == OP_ACL_DELETE ||
        op == OP_ROUTE_ADD || op == OP_ROUTE_DELETE) begin
      dmt_rule rule = model.decode_rule(command);
      string id = rule.id();
      bit is_add = op == OP_EM_ADD || op == OP_ACL_ADD || op == OP_ROUTE_ADD;
      bit edited = model.bundle_change[t].rule.exists(id);
      if (is_add && edited) hit("bundle_edit.delete_then_add");
      if (!is_add && edited) hit("bundle_edit.add_then_delete");
      if (op == OP_ROUTE_DELETE) begin
        if (rule.length == 0) hit("route_delete.default");
        if (route_covers(rule)) hit("route_delete.covering");
      end
    end
  endfunction
endclass
