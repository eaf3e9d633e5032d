typedef logic [EM_KEY_W_MAX-1:0] key_t;
typedef logic [HV_W-1:0] hv_t;
typedef logic [AXIS_W-1:0] beat_t;

// key bytes of table t kept, the rest cleared
function automatic key_t key_trim(int t, key_t key);
  key_t trimmed = '0;
  for (int j = 0; j < int'(KEY_BYTES[t]); j++) trimmed[8*j+:8] = key[8*j+:8];
  return trimmed;
endfunction

function automatic bit goto_allowed(int t, int goto_table);
  return (goto_table > t && goto_table < int'(TABLE_COUNT)) || goto_table == int'(TABLE_END);
endfunction

function automatic int command_key_beats(int t);
  return int'(key_beats(t));
endfunction

function automatic string status_name(logic [7:0] status);
  case (status)
    8'h00:   return "OK";
    8'h01:   return "DUPLICATE";
    8'h02:   return "NOT_FOUND";
    8'h03:   return "TABLE_FULL";
    8'h04:   return "NO_RESOURCES";
    8'h05:   return "LOG_FULL";
    8'h06:   return "BUSY";
    8'h07:   return "BAD_COMMAND";
    8'h08:   return "BUNDLE_FAILED";
    8'h09:   return "BAD_STATE";
    default: return $sformatf("status_%02h", status);
  endcase
endfunction

function automatic string opcode_name(logic [7:0] opcode);
  case (opcode)
    8'h01:   return "OPEN";
    8'h02:   return "COMMIT";
    8'h03:   return "ABORT";
    8'h10:   return "EM_ADD";
    8'h11:   return "EM_DELETE";
    8'h20:   return "ACL_ADD";
    8'h21:   return "ACL_DELETE";
    8'h30:   return "ROUTE_ADD";
    8'h31:   return "ROUTE_DELETE";
    8'h40:   return "MISS_POLICY";
    8'h50:   return "KEY_SELECT";
    8'h51:   return "ACL_MASK";
    8'h52:   return "ACL_OWNER";
    default: return $sformatf("op_%02h", opcode);
  endcase
endfunction

// one entry, rule or route with its action
class dmt_rule;
  table_kind_e kind;
  int table_index;
  key_t key;
  int mask_index;
  int priority_value;
  int rule_id;
  int vrf;
  int family;
  int length;
  logic [63:0] prefix;
  action_ptr_t action_ptr;
  table_id_t goto_table;
  metadata_t meta_value;
  metadata_t meta_mask;
  int acl_memory;
  int acl_bucket;

  function string id();
    case (kind)
      KIND_EXACT: return $sformatf("e%h", key);
      KIND_ACL: return $sformatf("a%0d_%h", mask_index, key[ACL_KEY_W-1:0]);
      default: return $sformatf("r%0d_%0d_%0d_%h", vrf, family, length, prefix);
    endcase
  endfunction

  function dmt_rule copy();
    dmt_rule other = new();
    other.kind = kind;
    other.table_index = table_index;
    other.key = key;
    other.mask_index = mask_index;
    other.priority_value = priority_value;
    other.rule_id = rule_id;
    other.vrf = vrf;
    other.family = family;
    other.length = length;
    other.prefix = prefix;
    other.action_ptr = action_ptr;
    other.goto_table = goto_table;
    other.meta_value = meta_value;
    other.meta_mask = meta_mask;
    other.acl_memory = acl_memory;
    other.acl_bucket = acl_bucket;
    return other;
  endfunction

  function string sprint();
    return $sformatf(
        "%s t%0d ptr=%05h goto=%0d value=%08h mask=%08h",
        id(),
        table_index,
        action_ptr,
        goto_table,
        meta_value,
        meta_mask
    );
  endfunction
endclass

// bucket hash of the specification: a 32-bit CRC, key bit width-1 first, all-ones start
function automatic logic [31:0] crc32_msb_first(key_t data, int width, logic [31:0] polynomial);
  logic [31:0] crc = '1;
  for (int i = width - 1; i >= 0; i--) begin
    logic feedback = crc[31] ^ data[i];
    crc = {crc[30:0], 1'b0};
    if (feedback) crc ^= polynomial;
  end
  return crc;
endfunction

localparam logic [31:0] EM_POLYNOMIAL[2] = '{32'h04C1_1DB7, 32'h1EDC_6F41};
localparam logic [31:0] ACL_POLYNOMIAL[16] = '{
    32'h741B_8CD7,
    32'h3258_3499,
    32'h8141_41AB,
    32'hA833_982B,
    32'hF4AC_FB13,
    32'h8001_801B,
    32'h5A08_49E7,
    32'h93A4_09EB,
    32'h32C0_0699,
    32'hF192_2815,
    32'h3AFF_2FAD,
    32'h6938_392D,
    32'h0B72_AC3B,
    32'h2A1D_7F5D,
    32'h2767_3637,
    32'hD120_C3B7
};

function automatic int em_bucket(int t, key_t key, int bank);
  int width = 8 * int'(KEY_BYTES[t]);
  int bits = t == 0 ? 9 : (t == 2 ? 12 : 11);
  logic [31:0] crc = crc32_msb_first(key_trim(t, key), width, EM_POLYNOMIAL[bank]);
  return int'(crc & ((32'd1 << bits) - 1));
endfunction

function automatic int acl_bucket_of(key_t masked_key, int memory);
  return int'(crc32_msb_first(masked_key, int'(ACL_KEY_W), ACL_POLYNOMIAL[memory]) & 32'hff);
endfunction

// route prefix with the bits past its length cleared
function automatic logic [63:0] prefix_trim(logic [63:0] prefix, int length);
  logic [63:0] keep;
  if (length <= 0) return '0;
  if (length >= 64) return prefix;
  keep = ~(64'hffff_ffff_ffff_ffff >> length);
  return prefix & keep;
endfunction

// a command as a list of beats, and what became of it
class dmt_command;
  beat_t beats[$];
  bit back_to_back;
  string note;

  bit accepted;
  bit done;
  bit lost;
  longint first_cycle;
  longint last_cycle;
  longint present_cycle;
  logic [63:0] completion;
  longint completion_cycle;
  int serial;

  function logic [7:0] opcode();
    return beats[0][7:0];
  endfunction

  function int table_index();
    return int'(beats[0][10:8]);
  endfunction

  function logic [15:0] tag();
    return beats[0][31:16];
  endfunction

  function logic [31:0] argument();
    return beats[0][63:32];
  endfunction

  function logic [7:0] status();
    return completion[15:8];
  endfunction

  function logic [15:0] generation();
    return completion[47:32];
  endfunction

  function string sprint();
    return $sformatf(
        "%s t%0d tag=%04h beats=%0d%s",
        opcode_name(
            opcode()
        ),
        table_index(),
        tag(),
        beats.size(),
        note == "" ? "" : {" (", note, ")"}
    );
  endfunction

  static function beat_t header(logic [7:0] opcode, int t, logic [15:0] tag, logic [31:0] argument);
    beat_t beat;
    beat = '0;
    beat[7:0] = opcode;
    beat[10:8] = t[2:0];
    beat[15:11] = 5'($urandom());
    beat[31:16] = tag;
    beat[63:32] = argument;
    return beat;
  endfunction

  static function dmt_command control(logic [7:0] opcode, logic [15:0] tag);
    dmt_command command = new();
    command.beats.push_back(header(opcode, $urandom_range(0, 7), tag, $urandom()));
    return command;
  endfunction

  static function beat_t action_beat(dmt_rule rule);
    beat_t beat = '0;
    beat[19:0]  = rule.action_ptr;
    beat[22:20] = rule.goto_table;
    return beat;
  endfunction

  static function beat_t metadata_beat(dmt_rule rule);
    return {rule.meta_mask, rule.meta_value};
  endfunction

  // key beats, with the bits past the table width filled with noise when asked
  static function void push_key(dmt_command command, int t, key_t key, bit noise);
    key_t padded = key;
    if (noise) begin
      for (int j = int'(KEY_BYTES[t]); j < int'(KEY_BYTES_MAX); j++) begin
        padded[8*j+:8] = 8'($urandom());
      end
    end
    for (int k = 0; k < command_key_beats(t); k++) begin
      beat_t beat = '0;
      for (int i = 0; i < 64; i++) begin
        if (64 * k + i < int'(EM_KEY_W_MAX)) beat[i] = padded[64*k+i];
        else if (noise) beat[i] = 1'($urandom());
      end
      command.beats.push_back(beat);
    end
  endfunction

  static function dmt_command em_add(dmt_rule rule, logic [15:0] tag);
    dmt_command command = new();
    beat_t action = action_beat(rule);
    action[63:23] = 41'({$urandom(), $urandom()});
    command.beats.push_back(header(OP_EM_ADD, rule.table_index, tag, $urandom()));
    command.beats.push_back(action);
    command.beats.push_back(metadata_beat(rule));
    push_key(command, rule.table_index, rule.key, 1'b1);
    return command;
  endfunction

  static function dmt_command em_delete(int t, key_t key, logic [15:0] tag);
    dmt_command command = new();
    command.beats.push_back(header(OP_EM_DELETE, t, tag, $urandom()));
    push_key(command, t, key, 1'b1);
    return command;
  endfunction

  static function dmt_command miss_policy(int t, int kind, int goto_table, action_ptr_t pointer,
                                          logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = $urandom();
    argument[19:0]  = pointer;
    argument[22:20] = goto_table[2:0];
    argument[25:24] = kind[1:0];
    command.beats.push_back(header(OP_MISS_POLICY, t, tag, argument));
    return command;
  endfunction

  static function dmt_command key_select(int t, int first, int count, key_sel_t selects[],
                                         logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = $urandom();
    beat_t beat = beat_t'({$urandom(), $urandom()});
    argument[5:0]  = first[5:0];
    argument[11:8] = count[3:0];
    for (int i = 0; i < 8; i++) begin
      if (i < selects.size()) beat[8*i+:7] = selects[i];
    end
    command.beats.push_back(header(OP_KEY_SELECT, t, tag, argument));
    command.beats.push_back(beat);
    return command;
  endfunction

  static function dmt_command acl_add(dmt_rule rule, logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = '0;
    argument[2:0]   = rule.mask_index[2:0];
    argument[15:4]  = rule.rule_id[11:0];
    argument[31:16] = rule.priority_value[15:0];
    command.beats.push_back(header(OP_ACL_ADD, rule.table_index, tag, argument));
    command.beats.push_back(action_beat(rule));
    command.beats.push_back(metadata_beat(rule));
    for (int k = 0; k < 5; k++) command.beats.push_back(rule.key[64*k+:64]);
    return command;
  endfunction

  static function dmt_command acl_delete(dmt_rule rule, logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = '0;
    argument[2:0] = rule.mask_index[2:0];
    command.beats.push_back(header(OP_ACL_DELETE, rule.table_index, tag, argument));
    for (int k = 0; k < 5; k++) command.beats.push_back(rule.key[64*k+:64]);
    return command;
  endfunction

  static function dmt_command route_add(dmt_rule rule, logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = '0;
    argument[7:0] = rule.vrf[7:0];
    argument[8] = rule.family[0];
    argument[22:16] = rule.length[6:0];
    command.beats.push_back(header(OP_ROUTE_ADD, 3, tag, argument));
    command.beats.push_back(action_beat(rule));
    command.beats.push_back(metadata_beat(rule));
    command.beats.push_back(rule.prefix);
    return command;
  endfunction

  static function dmt_command route_delete(dmt_rule rule, logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = '0;
    argument[7:0] = rule.vrf[7:0];
    argument[8] = rule.family[0];
    argument[22:16] = rule.length[6:0];
    command.beats.push_back(header(OP_ROUTE_DELETE, 3, tag, argument));
    command.beats.push_back(rule.prefix);
    return command;
  endfunction

  static function dmt_command acl_mask(int t, int mask_index, logic [ACL_KEY_W-1:0] mask,
                                       logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = '0;
    argument[2:0] = mask_index[2:0];
    command.beats.push_back(header(OP_ACL_MASK, t, tag, argument));
    for (int k = 0; k < 5; k++) command.beats.push_back(mask[64*k+:64]);
    return command;
  endfunction

  static function dmt_command acl_owner(int t, int memory, int mask_index, bit unowned,
                                        logic [15:0] tag);
    dmt_command command = new();
    logic [31:0] argument = '0;
    argument[3:0] = memory[3:0];
    argument[6:4] = mask_index[2:0];
    argument[7]   = unowned;
    command.beats.push_back(header(OP_ACL_OWNER, t, tag, argument));
    return command;
  endfunction
endclass

// a result as seen at the port or as predicted
class dmt_result;
  logic [TAG_W-1:0] tag;
  logic [TABLE_COUNT-1:0][ACTION_PTR_W-1:0] action_ptr;
  logic [TABLE_COUNT-1:0] executed;
  logic [TABLE_COUNT-1:0] hit;
  metadata_t metadata;
  generation_t generation;
  logic [1:0] disposition;
  table_id_t deciding_table;

  function bit same(dmt_result other);
    return tag === other.tag && action_ptr === other.action_ptr && executed === other.executed &&
        hit === other.hit && metadata === other.metadata && generation === other.generation &&
        disposition === other.disposition && deciding_table === other.deciding_table;
  endfunction

  // same walk, generation aside
  function bit same_walk(dmt_result other);
    return action_ptr === other.action_ptr && executed === other.executed && hit === other.hit &&
        metadata === other.metadata && disposition === other.disposition &&
        deciding_table === other.deciding_table;
  endfunction

  function string sprint();
    string text;
    text = $sformatf(
        "tag=%04h gen=%04h exec=%06b hit=%06b meta=%08h disp=%0d decide=%0d ptr=",
        tag,
        generation,
        executed,
        hit,
        metadata,
        disposition,
        deciding_table
    );
    for (int t = 0; t < int'(TABLE_COUNT); t++) begin
      text = {text, $sformatf("%s%05h", t == 0 ? "" : ",", action_ptr[t])};
    end
    return text;
  endfunction
endclass

// a key at the port
class dmt_key;
  longint cycle;
  logic [TAG_W-1:0] tag;
  hv_t hv;
  dmt_result observed;
  longint result_cycle;
endclass

// events seen at the ports before a cycle (and before the cycle before it): results, drops,
// punts, dropped keys, accepted keys, then per table the delivered results that executed it and
// that hit in it
localparam int LIVE_RESULTS = 0;
localparam int LIVE_DROPS = 1;
localparam int LIVE_PUNTS = 2;
localparam int LIVE_OVERRUNS = 3;
localparam int LIVE_KEYS = 4;
localparam int LIVE_LOOKUPS = 5;
localparam int LIVE_HITS = 11;
localparam int LIVE_COUNTS = 17;

// a counter of keys or results includes one from this many cycles after it is seen at its port
localparam int COUNT_FIRST_READ = 2;

// counters whose read boundary is probed with keys chosen from the model
typedef enum int {
  PROBE_LOOKUP,
  PROBE_HIT,
  PROBE_MISS,
  PROBE_DROP,
  PROBE_PUNT
} counter_probe_e;

// a register access
class dmt_axil_request;
  bit write;
  logic [15:0] address;
  logic [31:0] data;
  logic [3:0] strobe;
  int address_delay;
  int data_delay;
  longint not_before;

  bit done;
  bit lost;
  logic [31:0] read_data;
  logic [1:0] response;
  longint address_cycle;
  longint data_cycle;
  longint response_cycle;
  int unsigned snapshot[LIVE_COUNTS];
  int unsigned snapshot_older[LIVE_COUNTS];
  longint snapshot_last[LIVE_COUNTS];
endclass
