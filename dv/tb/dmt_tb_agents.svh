class dmt_report;
  static int errors;
  static int error_limit = 300;

  static function void error(string text);
    errors++;
    if (errors <= error_limit) $error("%s", text);
  endfunction
endclass

// header layout of the tests, set up through KEY_SELECT
//   bytes 0..3    initial metadata (byte 1 and byte 2 hold small zone values)
//   bytes 4..11   table 0 key
//   bytes 12..52  table 2 key bytes 1..41 (key byte 0 is metadata byte 2)
//   bytes 53..63  table 4 key bytes 0..10 (key byte 11 is metadata byte 1, bytes 12..17 zero)
//   bytes 12..51  table 1 key, bytes 22..59 table 5 key bytes 2..39 (bytes 0..1 metadata 1..2)
class dmt_layout;
  static function key_sel_t select_of(int t, int j);
    case (t)
      0: return key_sel_t'(4 + j);
      1: return key_sel_t'(12 + j);
      2: return j == 0 ? key_sel_t'(66) : key_sel_t'(11 + j);
      3: return j == 0 ? key_sel_t'(64) : key_sel_t'(11 + j);
      4: begin
        if (j < 11) return key_sel_t'(53 + j);
        if (j == 11) return key_sel_t'(65);
        return KEY_SEL_ZERO;
      end
      default: return j < 2 ? key_sel_t'(65 + j) : key_sel_t'(20 + j);
    endcase
  endfunction

  // a random key that the layout can produce
  static function key_t random_key(int t);
    key_t key;
    for (int w = 0; w < int'(EM_KEY_W_MAX) / 32; w++) key[32*w+:32] = $urandom();
    key[EM_KEY_W_MAX-1-:16] = 16'($urandom());
    key = key_trim(t, key);
    if (t == 2) key[7:0] = 8'($urandom_range(0, 3));
    if (t == 4) begin
      key[8*11+:8]  = 8'($urandom_range(0, 3));
      key[8*12+:48] = '0;
    end
    return key;
  endfunction

  // the header bits that make a table key match an ACL rule under its mask
  static function hv_t place_masked(int t, key_t key, logic [ACL_KEY_W-1:0] mask, hv_t hv);
    for (int j = 0; j < int'(KEY_BYTES[t]); j++) begin
      int source = int'(select_of(t, j));
      logic [7:0] bits = mask[8*j+:8];
      if (source < int'(HV_BYTES + META_BYTES)) begin
        int byte_index = source < int'(HV_BYTES) ? source : source - int'(HV_BYTES);
        hv[8*byte_index+:8] = (hv[8*byte_index+:8] & ~bits) | (key[8*j+:8] & bits);
      end
    end
    return hv;
  endfunction

  static function hv_t place(int t, key_t key, hv_t hv);
    case (t)
      0: for (int j = 0; j < 8; j++) hv[8*(4+j)+:8] = key[8*j+:8];
      2: begin
        hv[8*2+:8] = key[7:0];
        for (int j = 1; j < 42; j++) hv[8*(11+j)+:8] = key[8*j+:8];
      end
      4: begin
        for (int j = 0; j < 11; j++) hv[8*(53+j)+:8] = key[8*j+:8];
        hv[8*1+:8] = key[8*11+:8];
      end
      default: ;
    endcase
    return hv;
  endfunction
endclass

// the few knobs of a random bundle that go through the constraint solver
class dmt_knobs;
  rand int unsigned operations;
  rand bit abort_bundle;
  rand bit inject_failure;
  rand bit back_to_back;
  rand bit full_rate;
  rand int unsigned key_gap_max;
  rand int unsigned command_gap_percent;
  rand int unsigned ready_percent;

  constraint operations_range {
    operations inside {[1 : 60]};
    operations dist {
      [1 :  4] :/ 25,
      [5 : 60] :/ 75
    };
  }
  constraint ending {
    abort_bundle dist {
      1 := 15,
      0 := 85
    };
    inject_failure dist {
      1 := 12,
      0 := 88
    };
  }
  constraint pacing {
    key_gap_max inside {[1 : 12]};
    command_gap_percent <= 60;
    ready_percent inside {[10 : 100]};
    back_to_back -> command_gap_percent == 0;
  }
endclass

// header parser: one key at most every second cycle, or with idle gaps
class dmt_parser;
  virtual dmt_tb_if vif;
  dmt_model model;

  bit enable;
  bit full_rate;
  int gap_max;
  int hit_percent[TABLE_COUNT];
  int recent_percent;
  int idle_left;
  logic [TAG_W-1:0] next_tag;
  hv_t schedule[longint];
  int keys_driven;
  longint last_valid;

  // route keys: table 0 keys that set a VRF, and a route to aim at
  key_t vrf_key[int];
  int route_percent;
  bit route_recent;
  dmt_rule recent_route;

  function new(virtual dmt_tb_if vif, dmt_model model);
    this.vif = vif;
    this.model = model;
    gap_max = 6;
    hit_percent = '{60, 0, 50, 0, 50, 0};
    recent_percent = 0;
    next_tag = '0;
  endfunction

  function void start(bit full_rate);
    this.full_rate = full_rate;
    enable = 1'b1;
    idle_left = $urandom_range(0, 1);
  endfunction

  function key_t pick(int t);
    if (model.recent[t].size() > 0 && $urandom_range(0, 99) < recent_percent)
      return model.recent[t][$urandom_range(0, model.recent[t].size()-1)];
    return model.pool[t][$urandom_range(0, model.pool[t].size()-1)];
  endfunction

  // the VRF comes from a table 0 entry or from the initial metadata
  function hv_t place_route(hv_t hv, int vrf, int family, logic [63:0] address);
    if (vrf_key.exists(vrf) && $urandom_range(0, 3) != 0)
      hv = dmt_layout::place(0, vrf_key[vrf], hv);
    else hv[7:0] = 8'(vrf);
    hv[8*12+:8] = {7'($urandom()), 1'(family)};
    for (int j = 2; j < 10; j++) hv[8*(11+j)+:8] = address[8*(j-2)+:8];
    return hv;
  endfunction

  function hv_t make_hv();
    hv_t hv;
    for (int w = 0; w < int'(HV_W) / 32; w++) hv[32*w+:32] = $urandom();
    hv[8*1+:8] = 8'($urandom_range(0, 3));
    hv[8*2+:8] = 8'($urandom_range(0, 3));
    foreach (hit_percent[t]) begin
      if ($urandom_range(0, 99) >= hit_percent[t]) continue;
      if (TABLE_KIND[t] == KIND_EXACT && model.pool[t].size() > 0)
        hv = dmt_layout::place(t, pick(t), hv);
      if (TABLE_KIND[t] == KIND_ACL && model.acl_built) begin
        dmt_rule rule = model.store[t].random_rule();
        if (rule != null)
          hv = dmt_layout::place_masked(
              t, rule.key, model.acl_mask[t==1?0 : 1][rule.mask_index], hv
          );
      end
    end
    if (model.route_built && $urandom_range(0, 99) < route_percent) begin
      dmt_rule rule = route_recent && recent_route != null ? recent_route :
          model.store[3].random_rule();
      if (rule != null) begin
        logic [63:0] address = rule.prefix | (~prefix_trim(
            '1, rule.length
        ) & {$urandom(), $urandom()});
        if ($urandom_range(0, 3) == 0 && rule.length > 0) address ^= 64'(1) << (64 - rule.length);
        hv = place_route(hv, rule.vrf, rule.family, address);
      end
    end
    return hv;
  endfunction

  // drives what the block samples at the next edge
  function void drive(longint cycle, bit quiet);
    longint target = cycle + 1;
    bit valid = 1'b0;
    hv_t hv;
    if (schedule.exists(target)) begin
      valid = 1'b1;
      hv = schedule[target];
      schedule.delete(target);
    end else if (enable && !quiet) begin
      if (idle_left > 0) idle_left--;
      else if (schedule.exists(target + 1) || last_valid == cycle) idle_left = 0;
      else begin
        valid = 1'b1;
        hv = make_hv();
        idle_left = full_rate ? 1 : $urandom_range(1, gap_max);
      end
    end
    if (!valid) for (int w = 0; w < int'(HV_W) / 32; w++) hv[32*w+:32] = $urandom();
    vif.hv_valid <= valid;
    vif.hv_data  <= hv;
    vif.hv_tag   <= next_tag;
    if (valid) begin
      next_tag++;
      keys_driven++;
      last_valid = target;
    end
  endfunction
endclass

// packet editor: takes each result off the port
class dmt_editor;
  virtual dmt_tb_if vif;
  int results_seen;

  function new(virtual dmt_tb_if vif);
    this.vif = vif;
  endfunction

  function dmt_result observe();
    dmt_result result;
    if (vif.result_valid !== 1'b1) return null;
    result = new();
    result.tag = vif.result_tag;
    result.action_ptr = vif.result_action_ptr;
    result.executed = vif.result_executed;
    result.hit = vif.result_hit;
    result.metadata = vif.result_metadata;
    result.generation = vif.result_generation;
    result.disposition = vif.result_disposition;
    result.deciding_table = vif.result_deciding_table;
    results_seen++;
    return result;
  endfunction
endclass

// host: command driver, completion sink and register master
class dmt_host;
  virtual dmt_tb_if vif;

  // command driver
  dmt_command queue[$];
  dmt_command current;
  int beat;
  bit presenting;
  int gap_left;
  int gap_percent;
  int gap_max;
  logic [15:0] next_tag;
  int serial;
  longint stall_cycles;

  // completion sink
  int ready_percent;
  bit ready_hold_low;

  // register master
  dmt_axil_request writes[$];
  dmt_axil_request reads[$];
  dmt_axil_request write_now;
  dmt_axil_request read_now;
  int address_wait;
  int data_wait;
  bit address_done;
  bit data_done;
  int read_wait;
  bit read_address_done;
  int response_ready_percent;
  int unsigned live_counts[LIVE_COUNTS];
  int unsigned live_counts_started[LIVE_COUNTS];
  int unsigned live_counts_older[LIVE_COUNTS];
  longint live_last_cycle[LIVE_COUNTS];

  function new(virtual dmt_tb_if vif);
    this.vif = vif;
    gap_percent = 30;
    gap_max = 4;
    ready_percent = 100;
    response_ready_percent = 70;
    next_tag = '0;
  endfunction

  function logic [15:0] tag();
    next_tag++;
    return next_tag;
  endfunction

  function void send(dmt_command command);
    command.serial = serial++;
    queue.push_back(command);
  endfunction

  function bit commands_idle();
    return queue.size() == 0 && current == null;
  endfunction

  // everything in transfer is lost at a reset
  function void drop_all();
    if (current != null) current.lost = 1'b1;
    foreach (queue[i]) queue[i].lost = 1'b1;
    queue.delete();
    current = null;
    presenting = 1'b0;
    if (write_now != null) write_now.lost = 1'b1;
    if (read_now != null) read_now.lost = 1'b1;
    foreach (writes[i]) writes[i].lost = 1'b1;
    foreach (reads[i]) reads[i].lost = 1'b1;
    writes.delete();
    reads.delete();
    write_now = null;
    read_now  = null;
  endfunction

  function int pick_gap(dmt_command command);
    if (command.back_to_back) return 0;
    if ($urandom_range(0, 99) < gap_percent) return $urandom_range(1, gap_max);
    return 0;
  endfunction

  // command beat taken at this edge; returns the command whose last beat it was
  function dmt_command command_observe(longint cycle);
    dmt_command finished;
    if (presenting && vif.s_axis_cmd_tvalid === 1'b1 && vif.s_axis_cmd_tready === 1'b1) begin
      if (beat == 0) current.first_cycle = cycle;
      presenting = 1'b0;
      if (beat == current.beats.size() - 1) begin
        current.last_cycle = cycle;
        current.accepted = 1'b1;
        finished = current;
        current = null;
      end else begin
        beat++;
        gap_left = pick_gap(current);
      end
    end else if (presenting) stall_cycles++;
    return finished;
  endfunction

  function void command_drive(longint cycle, bit quiet);
    beat_t data = beat_t'({$urandom(), $urandom()});
    if (!presenting && !quiet) begin
      if (current == null && queue.size() > 0) begin
        current = queue.pop_front();
        beat = 0;
        gap_left = pick_gap(current);
      end
      if (current != null) begin
        if (gap_left > 0) gap_left--;
        else begin
          presenting = 1'b1;
          if (beat == 0) current.present_cycle = cycle + 1;
        end
      end
    end
    vif.s_axis_cmd_tvalid <= presenting;
    vif.s_axis_cmd_tdata  <= presenting ? current.beats[beat] : data;
    vif.s_axis_cmd_tlast  <= presenting ? beat == current.beats.size() - 1 : 1'($urandom());
  endfunction

  function bit completion_observe(output logic [63:0] data, output bit last);
    data = vif.m_axis_cpl_tdata;
    last = vif.m_axis_cpl_tlast;
    return vif.m_axis_cpl_tvalid === 1'b1 && vif.m_axis_cpl_tready === 1'b1;
  endfunction

  function void completion_drive();
    vif.m_axis_cpl_tready <= !ready_hold_low && $urandom_range(0, 99) < ready_percent;
  endfunction

  function void register_observe(longint cycle);
    if (write_now != null) begin
      if (vif.s_axil_bvalid === 1'b1 && vif.s_axil_bready === 1'b1) begin
        if (!address_done || !data_done)
          dmt_report::error($sformatf("cycle %0d: write response before address and data", cycle));
        write_now.response = vif.s_axil_bresp;
        write_now.response_cycle = cycle;
        write_now.done = 1'b1;
        write_now = null;
      end
    end else if (vif.s_axil_bvalid === 1'b1) begin
      dmt_report::error($sformatf("cycle %0d: write response with no write outstanding", cycle));
    end
    if (write_now != null) begin
      if (vif.s_axil_awvalid === 1'b1 && vif.s_axil_awready === 1'b1) begin
        address_done = 1'b1;
        write_now.address_cycle = cycle;
      end
      if (vif.s_axil_wvalid === 1'b1 && vif.s_axil_wready === 1'b1) begin
        data_done = 1'b1;
        write_now.data_cycle = cycle;
      end
    end
    if (read_now != null) begin
      if (vif.s_axil_rvalid === 1'b1 && vif.s_axil_rready === 1'b1) begin
        if (!read_address_done)
          dmt_report::error($sformatf("cycle %0d: read data before the read address", cycle));
        read_now.read_data = vif.s_axil_rdata;
        read_now.response = vif.s_axil_rresp;
        read_now.response_cycle = cycle;
        read_now.done = 1'b1;
        read_now = null;
      end
    end else if (vif.s_axil_rvalid === 1'b1) begin
      dmt_report::error($sformatf("cycle %0d: read data with no read outstanding", cycle));
    end
    if (read_now != null && vif.s_axil_arvalid === 1'b1 && vif.s_axil_arready === 1'b1) begin
      read_address_done = 1'b1;
      read_now.address_cycle = cycle;
      read_now.snapshot = live_counts;
      read_now.snapshot_older = live_counts_older;
      read_now.snapshot_last = live_last_cycle;
    end
  endfunction

  function void register_drive(longint cycle, bit quiet);
    bit awvalid = 1'b0;
    bit wvalid = 1'b0;
    bit arvalid = 1'b0;
    if (write_now == null && writes.size() > 0 && !quiet && writes[0].not_before <= cycle + 1) begin
      write_now = writes.pop_front();
      address_wait = write_now.address_delay;
      data_wait = write_now.data_delay;
      address_done = 1'b0;
      data_done = 1'b0;
    end
    if (write_now != null) begin
      if (!address_done) begin
        if (address_wait > 0) address_wait--;
        else awvalid = 1'b1;
      end
      if (!data_done) begin
        if (data_wait > 0) data_wait--;
        else wvalid = 1'b1;
      end
    end
    if (read_now == null && reads.size() > 0 && !quiet && reads[0].not_before <= cycle + 1) begin
      read_now = reads.pop_front();
      read_wait = read_now.address_delay;
      read_address_done = 1'b0;
    end
    if (read_now != null && !read_address_done) begin
      if (read_wait > 0) read_wait--;
      else arvalid = 1'b1;
    end
    vif.s_axil_awvalid <= awvalid;
    vif.s_axil_awaddr  <= awvalid ? write_now.address : 16'($urandom());
    vif.s_axil_awprot  <= 3'($urandom());
    vif.s_axil_wvalid  <= wvalid;
    vif.s_axil_wdata   <= wvalid ? write_now.data : $urandom();
    vif.s_axil_wstrb   <= wvalid ? write_now.strobe : 4'($urandom());
    vif.s_axil_bready  <= $urandom_range(0, 99) < response_ready_percent;
    vif.s_axil_arvalid <= arvalid;
    vif.s_axil_araddr  <= arvalid ? read_now.address : 16'($urandom());
    vif.s_axil_arprot  <= 3'($urandom());
    vif.s_axil_rready  <= $urandom_range(0, 99) < response_ready_percent;
  endfunction
endclass
