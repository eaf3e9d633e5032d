package dmt_pkg;

  // pipeline
  localparam int unsigned LATENCY = 96;
  localparam int unsigned TABLE_COUNT = 6;
  localparam int unsigned TABLE_ID_W = 3;
  localparam logic [TABLE_ID_W-1:0] TABLE_END = 3'd7;

  localparam int unsigned KEY_BUILD_CYCLES = 2;
  localparam int unsigned RESOLVE_CYCLES = 2;
  localparam int unsigned EM_LOOKUP_CYCLES = 5;
  localparam int unsigned ACL_LOOKUP_CYCLES = 7;
  localparam int unsigned LPM_LOOKUP_CYCLES = 28;

  // first stage of each slot, counted from the cycle the key is at the port
  localparam int unsigned SLOT_START[TABLE_COUNT] = '{1, 11, 23, 33, 69, 79};
  localparam int unsigned SLOT_CYCLES[TABLE_COUNT] = '{10, 12, 10, 36, 10, 12};
  localparam int unsigned OUTPUT_STAGE = 91;

  // header vector and result
  localparam int unsigned HV_BYTES = 64;
  localparam int unsigned HV_W = HV_BYTES * 8;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned META_W = 32;
  localparam int unsigned META_BYTES = META_W / 8;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned ACTION_PTR_W = 20;

  typedef logic [TABLE_ID_W-1:0] table_id_t;
  typedef logic [GEN_W-1:0] generation_t;
  typedef logic [META_W-1:0] metadata_t;
  typedef logic [ACTION_PTR_W-1:0] action_ptr_t;

  typedef enum logic [1:0] {
    DISP_FORWARD = 2'd0,
    DISP_DROP    = 2'd1,
    DISP_PUNT    = 2'd2
  } disposition_e;

  typedef enum logic [1:0] {
    MISS_DROP = 2'd0,
    MISS_GOTO = 2'd1,
    MISS_PUNT = 2'd2
  } miss_kind_e;

  typedef struct packed {
    table_id_t   goto_table;
    metadata_t   meta_value;
    metadata_t   meta_mask;
    action_ptr_t action_ptr;
  } action_t;

  localparam int unsigned ACTION_W = $bits(action_t);

  typedef struct packed {
    miss_kind_e  kind;
    table_id_t   goto_table;
    action_ptr_t action_ptr;
  } miss_policy_t;

  typedef struct packed {
    logic [TAG_W-1:0]                        tag;
    logic [TABLE_COUNT-1:0][ACTION_PTR_W-1:0] action_ptr;
    logic [TABLE_COUNT-1:0]                  executed;
    logic [TABLE_COUNT-1:0]                  hit;
    metadata_t                               metadata;
    generation_t                             generation;
    disposition_e                            disposition;
    table_id_t                               deciding_table;
  } result_t;

  // key selection
  localparam int unsigned KEY_SEL_W = 7;
  localparam logic [KEY_SEL_W-1:0] KEY_SEL_META_BASE = 7'd64;
  localparam logic [KEY_SEL_W-1:0] KEY_SEL_ZERO = 7'h7f;
  localparam int unsigned KEY_BYTES_MAX = 42;
  localparam int unsigned KEY_BYTE_INDEX_W = 6;
  localparam int unsigned KEY_SEL_PER_COMMAND = 8;
  localparam int unsigned KEY_BYTES[TABLE_COUNT] = '{8, 40, 42, 10, 18, 40};

  typedef logic [KEY_SEL_W-1:0] key_sel_t;

  // table kinds
  typedef enum logic [1:0] {
    KIND_EXACT = 2'd0,
    KIND_ACL   = 2'd1,
    KIND_LPM   = 2'd2
  } table_kind_e;

  localparam table_kind_e TABLE_KIND[TABLE_COUNT] = '{
    KIND_EXACT, KIND_ACL, KIND_EXACT, KIND_LPM, KIND_EXACT, KIND_ACL
  };

  // entry flags
  typedef struct packed {
    logic active;
    logic pending_add;
    logic pending_delete;
  } entry_flags_t;

  localparam entry_flags_t FLAGS_EMPTY = '{active: 1'b0, pending_add: 1'b0, pending_delete: 1'b0};
  localparam entry_flags_t FLAGS_ACTIVE = '{active: 1'b1, pending_add: 1'b0, pending_delete: 1'b0};
  localparam entry_flags_t FLAGS_PENDING_ADD = '{active: 1'b0, pending_add: 1'b1, pending_delete: 1'b0};
  localparam entry_flags_t FLAGS_PENDING_DELETE = '{active: 1'b1, pending_add: 1'b0, pending_delete: 1'b1};

  // bundle log
  localparam int unsigned LOG_DEPTH = 1024;
  localparam int unsigned LOG_INDEX_W = 10;
  localparam int unsigned LOG_COUNT_W = LOG_INDEX_W + 1;
  localparam int unsigned DRAIN_CYCLES = 100;

  // exact-match geometry
  localparam int unsigned EM_BANKS = 2;
  localparam int unsigned EM_WAYS = 4;
  localparam int unsigned EM_STASH = 16;
  localparam int unsigned EM_STASH_INDEX_W = 4;
  localparam int unsigned EM_BUCKET_W_MAX = 12;
  localparam int unsigned EM_KEY_W_MAX = 336;
  localparam int unsigned EM_TABLES = 3;
  localparam int unsigned EM_TABLE_ID[EM_TABLES] = '{0, 2, 4};
  localparam int unsigned EM_KEY_W[EM_TABLES] = '{64, 336, 144};
  localparam int unsigned EM_BUCKET_W[EM_TABLES] = '{9, 12, 11};
  localparam int unsigned EM_CUCKOO_PATH_MAX = 16;

  // admission limit: 15/16 of the bank slots, stash included in the count
  localparam int unsigned EM_CAPACITY[EM_TABLES] = '{3840, 30720, 15360};
  localparam int unsigned EM_OCCUPANCY_W = 16;
  localparam int unsigned MAINT_READ_CYCLES = 2;

  typedef struct packed {
    entry_flags_t                 flags;
    logic [LOG_INDEX_W-1:0]       log_index;
    action_t                      action;
    logic [EM_KEY_W_MAX-1:0]      key;
  } em_entry_t;

  // stored entry width of one exact-match table
  function automatic int unsigned em_entry_w(int unsigned key_w);
    return $bits(entry_flags_t) + LOG_INDEX_W + ACTION_W + key_w;
  endfunction

  // maintenance request to one bank of an exact-match table
  typedef struct packed {
    logic                        write;
    logic [EM_BUCKET_W_MAX-1:0]  bucket;
    logic [EM_WAYS-1:0]          way_enable;
    em_entry_t                   entry;
  } em_maint_req_t;

  typedef struct packed {
    logic                         write;
    logic [EM_STASH_INDEX_W-1:0]  index;
    em_entry_t                    entry;
  } em_stash_write_t;

  // acl geometry
  localparam int unsigned ACL_MASKS = 8;
  localparam int unsigned ACL_MASK_INDEX_W = 3;
  localparam int unsigned ACL_MEMORIES = 16;
  localparam int unsigned ACL_MEMORY_INDEX_W = 4;
  localparam int unsigned ACL_BUCKETS = 256;
  localparam int unsigned ACL_BUCKET_W = 8;
  localparam int unsigned ACL_WAYS = 4;
  localparam int unsigned ACL_STASH = 16;
  localparam int unsigned ACL_KEY_W = 320;
  localparam int unsigned ACL_PRIORITY_W = 16;
  localparam int unsigned ACL_RULE_ID_W = 12;

  typedef struct packed {
    logic                       owned;
    logic [ACL_MASK_INDEX_W-1:0] mask;
  } acl_owner_t;

  typedef struct packed {
    entry_flags_t                flags;
    logic [LOG_INDEX_W-1:0]      log_index;
    logic [ACL_PRIORITY_W-1:0]   priority_value;
    logic [ACL_RULE_ID_W-1:0]    rule_id;
    action_t                     action;
    logic [ACL_KEY_W-1:0]        key;
  } acl_entry_t;

  // lpm geometry
  localparam int unsigned LPM_LEVELS = 8;
  localparam int unsigned LPM_VRFS = 256;
  localparam int unsigned LPM_ROOTS = 512;
  localparam int unsigned LPM_LEVEL0_NODES = 1024;
  localparam int unsigned LPM_LEVEL_NODES = 2048;
  localparam int unsigned LPM_RESULTS = 16384;
  localparam int unsigned LPM_ADDRESS_W = 64;
  localparam int unsigned LPM_LENGTH_W = 7;
  localparam int unsigned LPM_IPV4_LENGTH_MAX = 32;
  localparam int unsigned LPM_IPV6_LENGTH_MAX = 64;

  // command stream
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned CMD_PAYLOAD_BEATS = 8;
  localparam int unsigned CMD_BEAT_COUNT_W = 4;

  typedef enum logic [7:0] {
    OP_BUNDLE_OPEN   = 8'h01,
    OP_BUNDLE_COMMIT = 8'h02,
    OP_BUNDLE_ABORT  = 8'h03,
    OP_EM_ADD        = 8'h10,
    OP_EM_DELETE     = 8'h11,
    OP_ACL_ADD       = 8'h20,
    OP_ACL_DELETE    = 8'h21,
    OP_ROUTE_ADD     = 8'h30,
    OP_ROUTE_DELETE  = 8'h31,
    OP_MISS_POLICY   = 8'h40,
    OP_KEY_SELECT    = 8'h50,
    OP_ACL_MASK      = 8'h51,
    OP_ACL_OWNER     = 8'h52
  } opcode_e;

  typedef enum logic [7:0] {
    STATUS_OK            = 8'h00,
    STATUS_DUPLICATE     = 8'h01,
    STATUS_NOT_FOUND     = 8'h02,
    STATUS_TABLE_FULL    = 8'h03,
    STATUS_NO_RESOURCES  = 8'h04,
    STATUS_LOG_FULL      = 8'h05,
    STATUS_BUSY          = 8'h06,
    STATUS_BAD_COMMAND   = 8'h07,
    STATUS_BUNDLE_FAILED = 8'h08,
    STATUS_BAD_STATE     = 8'h09
  } status_e;

  // header beat of every command
  typedef struct packed {
    logic [31:0]         argument;
    logic [15:0]         tag;
    logic [4:0]          reserved;
    table_id_t           table_id;
    logic [7:0]          opcode;
  } cmd_header_t;

  // a whole command as it leaves the command receiver
  typedef struct packed {
    logic                                      framing_error;
    logic [CMD_BEAT_COUNT_W-1:0]               beat_count;
    cmd_header_t                               header;
    logic [CMD_PAYLOAD_BEATS-1:0][AXIS_W-1:0]  payload;
  } command_t;

  typedef struct packed {
    logic [15:0] reserved;
    generation_t generation;
    logic [15:0] tag;
    status_e     status;
    logic [7:0]  opcode;
  } completion_t;

  // bundle log record
  typedef enum logic [1:0] {
    RECORD_NONE  = 2'd0,
    RECORD_EXACT = 2'd1,
    RECORD_ACL   = 2'd2,
    RECORD_ROUTE = 2'd3
  } record_kind_e;

  typedef struct packed {
    record_kind_e                 kind;
    logic                         is_delete;
    logic [1:0]                   em_table;
    logic                         in_stash;
    logic                         bank;
    logic [EM_BUCKET_W_MAX-1:0]   bucket;
    logic [EM_STASH_INDEX_W-1:0]  slot;
    em_entry_t                    entry;
  } log_record_t;

  // a write of the sweep or the rollback, routed by the update engine
  typedef struct packed {
    record_kind_e                 kind;
    logic [1:0]                   em_table;
    logic                         in_stash;
    logic                         bank;
    logic [EM_BUCKET_W_MAX-1:0]   bucket;
    logic [EM_STASH_INDEX_W-1:0]  slot;
    em_entry_t                    entry;
  } walk_write_t;

  // the fields of a walk write that route it, which lead the write
  typedef struct packed {
    record_kind_e                 kind;
    logic [1:0]                   em_table;
    logic                         in_stash;
    logic                         bank;
    logic [EM_BUCKET_W_MAX-1:0]   bucket;
    logic [EM_STASH_INDEX_W-1:0]  slot;
  } walk_header_t;

  // the entry of the write is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_header_t walk_header_of(walk_write_t write);
    return write[$bits(walk_write_t)-1:$bits(em_entry_t)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic walk_write_t walk_write_from(walk_header_t header, em_entry_t entry);
    return {header, entry};
  endfunction

  typedef enum logic [1:0] {
    BUNDLE_REQ_OPEN  = 2'd0,
    BUNDLE_REQ_CLOSE = 2'd1,
    BUNDLE_REQ_ABORT = 2'd2,
    BUNDLE_REQ_FAIL  = 2'd3
  } bundle_request_e;

  // bundle controller state seen by the host
  typedef enum logic [2:0] {
    BUNDLE_IDLE     = 3'd0,
    BUNDLE_OPEN     = 3'd1,
    BUNDLE_FAILED   = 3'd2,
    BUNDLE_DRAIN    = 3'd3,
    BUNDLE_SWEEP    = 3'd4,
    BUNDLE_ROLLBACK = 3'd5
  } bundle_state_e;

  // key bytes a command carries for a table
  function automatic int unsigned key_beats(table_id_t table_index);
    return (KEY_BYTES[table_index] + 7) / 8;
  endfunction

  // pending flags count as committed only for packets of the owner generation
  function automatic logic entry_visible(entry_flags_t flags, logic lookup_committed);
    case (flags)
      FLAGS_ACTIVE:         return 1'b1;
      FLAGS_PENDING_ADD:    return lookup_committed;
      FLAGS_PENDING_DELETE: return !lookup_committed;
      default:              return 1'b0;
    endcase
  endfunction

endpackage
