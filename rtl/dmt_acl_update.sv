module dmt_acl_update
  import dmt_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2,
    localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH),
    localparam int unsigned OCCUPANCY_W = 16
) (
    input logic clk,
    input logic rst_n,

    // operation from the command unit
    input  logic                          upd_acl_start,
    input  command_t                      upd_acl_command,
    input  logic                          upd_acl_log_full,
    input  logic        [LOG_INDEX_W-1:0] upd_acl_log_index,
    output logic                          acl_upd_done,
    output status_e                       acl_upd_status,
    output logic                          acl_upd_log_append,
    output log_record_t                   acl_upd_log_record,
    output logic                          acl_upd_cancel,
    output logic        [LOG_INDEX_W-1:0] acl_upd_cancel_index,

    // sweep and rollback writes
    input  logic        upd_acl_walk_valid,
    output logic        acl_upd_walk_ready,
    input  walk_write_t upd_acl_walk_write,

    // maintenance ports, index 0 for table 1 and 1 for table 5
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_valid,
    input  logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   acl_upd_req_ready,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_write,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] upd_acl_req_bucket,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0][    ACL_WAYS-1:0] upd_acl_req_way_enable,
    output acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_entry,
    input  logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   acl_upd_rsp_valid,
    input  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0][    ACL_WAYS-1:0] acl_upd_rsp_entries,

    // stashes
    output logic [ACL_TABLES-1:0] upd_acl_stash_write,
    output logic [ACL_TABLES-1:0][STASH_INDEX_W-1:0] upd_acl_stash_index,
    output logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] upd_acl_stash_mask,
    output acl_entry_t [ACL_TABLES-1:0] upd_acl_stash_entry,
    input acl_entry_t [ACL_TABLES-1:0][ACL_STASH-1:0] acl_upd_stash,
    input logic [ACL_TABLES-1:0][ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,

    // layout
    output logic       [ACL_TABLES-1:0]                                        upd_acl_mask_write,
    output logic       [ACL_TABLES-1:0][  ACL_MASK_INDEX_W-1:0]                upd_acl_mask_index,
    output logic       [ACL_TABLES-1:0][         ACL_KEY_W-1:0]                upd_acl_mask_value,
    output logic       [ACL_TABLES-1:0]                                        upd_acl_owner_write,
    output logic       [ACL_TABLES-1:0][ACL_MEMORY_INDEX_W-1:0]                upd_acl_owner_memory,
    output acl_owner_t [ACL_TABLES-1:0]                                        upd_acl_owner,
    input  logic       [ACL_TABLES-1:0][         ACL_MASKS-1:0][ACL_KEY_W-1:0] acl_upd_masks,
    input  acl_owner_t [ACL_TABLES-1:0][      ACL_MEMORIES-1:0]                acl_upd_owners,

    // fill, pending rules included
    output logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0]                  acl_upd_occupancy,
    output logic [ACL_TABLES-1:0][  ACL_MASKS-1:0][OCCUPANCY_W-1:0] acl_upd_mask_occupancy
);

  localparam int unsigned TABLE_INDEX_W = $clog2(ACL_TABLES);
  localparam int unsigned TABLE_SLOTS = 2 ** TABLE_ID_W;
  localparam int unsigned HASH_FUNCTION_BASE = 2;
  localparam int unsigned WAY_INDEX_W = $clog2(ACL_WAYS);
  localparam int unsigned KEY_BEATS = ACL_KEY_W / AXIS_W;
  localparam int unsigned ADD_KEY_BEAT = 2;
  localparam int unsigned RULE_W = ACL_PRIORITY_W + ACL_RULE_ID_W + ACTION_W + ACL_KEY_W;
  localparam int unsigned MEMORY_OCCUPANCY_W = $clog2(ACL_BUCKETS * ACL_WAYS + 1);

  typedef logic [TABLE_INDEX_W-1:0] table_index_t;
  typedef logic [ACL_MEMORY_INDEX_W-1:0] memory_index_t;
  typedef logic [WAY_INDEX_W-1:0] way_t;
  typedef logic [STASH_INDEX_W-1:0] stash_index_t;
  typedef logic [ACL_MASK_INDEX_W-1:0] mask_index_t;

  // the rule as a log record carries it, entry bits 434:0
  typedef struct packed {
    logic [ACL_PRIORITY_W-1:0] priority_value;
    logic [ACL_RULE_ID_W-1:0]  rule_id;
    action_t                   action;
    logic [ACL_KEY_W-1:0]      key;
  } rule_t;

  // header argument fields
  typedef struct packed {
    logic [ACL_PRIORITY_W-1:0] priority_value;
    logic [ACL_RULE_ID_W-1:0]  rule_id;
    logic                      reserved;
    mask_index_t               mask;
  } rule_argument_t;

  typedef struct packed {
    logic [23:0]   reserved;
    logic          unowned;
    mask_index_t   mask;
    memory_index_t memory;
  } owner_argument_t;

  // action beats
  typedef struct packed {
    logic [AXIS_W-ACTION_PTR_W-TABLE_ID_W-1:0] reserved;
    table_id_t                                 goto_table;
    action_ptr_t                               action_ptr;
  } action_beat_1_t;

  typedef struct packed {
    metadata_t meta_mask;
    metadata_t meta_value;
  } action_beat_2_t;

  typedef enum logic [2:0] {
    CLASS_BAD,
    CLASS_ADD,
    CLASS_DELETE,
    CLASS_MASK,
    CLASS_OWNER
  } command_class_e;

  typedef enum logic [3:0] {
    ACL_IDLE        = 4'd0,
    ACL_CHECK       = 4'd1,
    ACL_HASH        = 4'd2,
    ACL_READ        = 4'd3,
    ACL_COMPARE     = 4'd4,
    ACL_CHOOSE      = 4'd5,
    ACL_FETCH       = 4'd6,
    ACL_BUILD       = 4'd7,
    ACL_WRITE       = 4'd8,
    ACL_STASH_WRITE = 4'd9,
    ACL_FINISH      = 4'd10
  } state_e;

  // which of the eight table ids are ACL tables, and their position among them
  function automatic logic [TABLE_SLOTS-1:0] acl_tables();
    logic [TABLE_SLOTS-1:0] tables;
    tables = '0;
    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      tables[t] = TABLE_KIND[t] == KIND_ACL;
    end
    return tables;
  endfunction

  function automatic logic [TABLE_SLOTS-1:0][TABLE_INDEX_W-1:0] acl_indices();
    logic        [TABLE_SLOTS-1:0][TABLE_INDEX_W-1:0] indices;
    int unsigned                                      count;
    indices = '0;
    count   = 0;
    for (int unsigned t = 0; t < TABLE_COUNT; t++) begin
      if (TABLE_KIND[t] == KIND_ACL) begin
        indices[t] = TABLE_INDEX_W'(count);
        count++;
      end
    end
    return indices;
  endfunction

  function automatic log_record_t rule_record(logic is_delete, table_index_t table_index,
                                              logic in_stash, memory_index_t memory,
                                              logic [ACL_BUCKET_W-1:0] bucket, way_t way,
                                              stash_index_t slot, mask_index_t mask, rule_t rule);
    log_record_t record;
    record           = '0;
    record.kind      = RECORD_ACL;
    record.is_delete = is_delete;
    record.em_table  = 2'(table_index);
    record.in_stash  = in_stash;
    if (in_stash) begin
      // a stash slot does not know its mask from its location
      record.bucket = EM_BUCKET_W_MAX'(mask);
      record.slot   = slot;
    end else begin
      record.bucket = {memory, bucket};
      record.slot   = EM_STASH_INDEX_W'(way);
    end
    record.entry[RULE_W-1:0] = rule;
    return record;
  endfunction

  localparam logic [TABLE_SLOTS-1:0] ACL_TABLE_SET = acl_tables();
  localparam logic [TABLE_SLOTS-1:0][TABLE_INDEX_W-1:0] ACL_INDEX = acl_indices();

  // command
  state_e                                                     state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  command_t                                                   command_q;
  cmd_header_t                                                header;
  rule_argument_t                                             rule_argument;
  owner_argument_t                                            owner_argument;
  action_beat_1_t                                             action_beat_1;
  /* verilator lint_on UNUSEDSIGNAL */
  action_beat_2_t                                             action_beat_2;
  logic                                                       log_full_q;
  logic            [ LOG_INDEX_W-1:0]                         log_index_q;
  command_class_e                                             decode_class;
  logic                                                       table_legal;
  logic                                                       goto_legal;
  command_class_e                                             class_q;
  table_index_t                                               table_q;
  mask_index_t                                                rule_mask;
  logic            [   ACL_KEY_W-1:0]                         command_key;
  logic            [   ACL_KEY_W-1:0]                         mask_value;
  logic            [   ACL_KEY_W-1:0]                         masked_key_q;
  rule_t                                                      new_rule;

  // candidate buckets and reads
  logic            [ACL_MEMORIES-1:0][      ACL_BUCKET_W-1:0] hash_bucket;
  logic            [ACL_MEMORIES-1:0][      ACL_BUCKET_W-1:0] bucket_q;
  logic            [ACL_MEMORIES-1:0]                         owned_by_mask;
  logic            [ACL_MEMORIES-1:0]                         read_request_q;
  logic            [ACL_MEMORIES-1:0]                         read_wait_q;
  logic            [ACL_MEMORIES-1:0]                         read_accept;
  logic            [ACL_MEMORIES-1:0]                         read_return;
  logic            [ACL_MEMORIES-1:0]                         table_ready;
  logic            [ACL_MEMORIES-1:0]                         table_rsp_valid;
  acl_entry_t      [ACL_MEMORIES-1:0][          ACL_WAYS-1:0] table_rsp_entries;
  acl_entry_t      [   ACL_STASH-1:0]                         table_stash;
  logic            [   ACL_STASH-1:0][  ACL_MASK_INDEX_W-1:0] table_stash_mask;
  logic            [   ACL_MASKS-1:0][       OCCUPANCY_W-1:0] table_mask_occupancy;
  logic            [ACL_MEMORIES-1:0][MEMORY_OCCUPANCY_W-1:0] table_memory_occupancy;
  acl_owner_t                                                 owner_now;
  logic                                                       owner_busy;

  // slot choice
  logic            [ACL_MEMORIES-1:0][          ACL_WAYS-1:0] way_match;
  logic            [   ACL_STASH-1:0]                         stash_match;
  logic                                                       any_match;
  logic                                                       any_free;
  logic                                                       stash_free;
  memory_index_t                                              free_memory;
  way_t                                                       free_way;
  stash_index_t                                               free_stash;
  memory_index_t                                              match_memory;
  way_t                                                       match_way;
  stash_index_t                                               match_stash;

  // target and write
  logic                                                       target_in_stash_q;
  memory_index_t                                              target_memory_q;
  way_t                                                       target_way_q;
  stash_index_t                                               target_stash_q;
  acl_entry_t                                                 found_entry_q;
  acl_entry_t                                                 write_entry_q;
  logic                                                       write_accept;
  logic                                                       fill_q;
  logic                                                       free_q;

  status_e                                                    status_q;
  log_record_t                                                record_q;
  logic                                                       cancel_q;
  logic            [ LOG_INDEX_W-1:0]                         cancel_index_q;
  logic                                                       mask_write_q;
  logic                                                       owner_write_q;
  mask_index_t                                                layout_mask_index_q;
  logic            [   ACL_KEY_W-1:0]                         layout_mask_value_q;
  memory_index_t                                              layout_owner_memory_q;
  acl_owner_t                                                 layout_owner_q;

  // ports
  logic            [ACL_MEMORIES-1:0]                         command_req_valid;

  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                       operation_idle;
  logic                                                       operation_choose;
  /* verilator lint_on UNUSEDSIGNAL */

  // command register
  always_ff @(posedge clk) begin
    if (state_q == ACL_IDLE && upd_acl_start) begin
      command_q   <= upd_acl_command;
      log_full_q  <= upd_acl_log_full;
      log_index_q <= upd_acl_log_index;
      table_q     <= ACL_INDEX[upd_acl_command.header.table_id];
    end
  end

  assign header = command_q.header;
  assign rule_argument = rule_argument_t'(header.argument);
  assign owner_argument = owner_argument_t'(header.argument);
  assign action_beat_1 = action_beat_1_t'(command_q.payload[0]);
  assign action_beat_2 = action_beat_2_t'(command_q.payload[1]);
  assign rule_mask = rule_argument.mask;

  assign command_key = (header.opcode == OP_ACL_ADD) ?
      command_q.payload[ADD_KEY_BEAT+KEY_BEATS-1:ADD_KEY_BEAT] : command_q.payload[KEY_BEATS-1:0];

  assign new_rule = '{
          priority_value: rule_argument.priority_value,
          rule_id: rule_argument.rule_id,
          action: '{
              goto_table: action_beat_1.goto_table,
              meta_value: action_beat_2.meta_value,
              meta_mask: action_beat_2.meta_mask,
              action_ptr: action_beat_1.action_ptr
          },
          key: masked_key_q
      };

  // decode; the beat count was judged by the receiver
  assign table_legal = ACL_TABLE_SET[header.table_id];
  assign goto_legal = action_beat_1.goto_table > header.table_id &&
      (action_beat_1.goto_table == TABLE_END || action_beat_1.goto_table < TABLE_ID_W'(TABLE_COUNT));

  always_comb begin
    decode_class = CLASS_BAD;
    case (header.opcode)
      OP_ACL_ADD:    decode_class = goto_legal ? CLASS_ADD : CLASS_BAD;
      OP_ACL_DELETE: decode_class = CLASS_DELETE;
      OP_ACL_MASK:   decode_class = CLASS_MASK;
      OP_ACL_OWNER:  decode_class = CLASS_OWNER;
      default:       decode_class = CLASS_BAD;
    endcase
    if (command_q.framing_error || !table_legal) begin
      decode_class = CLASS_BAD;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ACL_CHECK) begin
      class_q <= decode_class;
    end
  end

  // masked key, taken in the check cycle
  assign mask_value = acl_upd_masks[table_q][rule_mask];

  always_ff @(posedge clk) begin
    if (state_q == ACL_CHECK) begin
      masked_key_q <= command_key & mask_value;
    end
  end

  // candidate bucket in every memory
  for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_hash
    dmt_hash #(
        .KEY_W   (ACL_KEY_W),
        .INDEX_W (ACL_BUCKET_W),
        .FUNCTION(HASH_FUNCTION_BASE + j)
    ) u_hash (
        .hash_key  (masked_key_q),
        .hash_index(hash_bucket[j])
    );

    assign owned_by_mask[j] = acl_upd_owners[table_q][j].owned &&
        acl_upd_owners[table_q][j].mask == rule_mask;
  end

  always_ff @(posedge clk) begin
    if (state_q == ACL_HASH) begin
      bucket_q <= hash_bucket;
    end
  end

  // bucket reads, one per owned memory, all in flight at once
  assign read_accept = command_req_valid & table_ready & read_request_q;
  assign read_return = table_rsp_valid & read_wait_q & ~read_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_request_q <= '0;
      read_wait_q    <= '0;
    end else if (state_q == ACL_HASH) begin
      read_request_q <= owned_by_mask;
      read_wait_q    <= owned_by_mask;
    end else if (state_q == ACL_CHOOSE && class_q == CLASS_DELETE && way_match != '0) begin
      read_request_q <= ACL_MEMORIES'(1) << match_memory;
      read_wait_q    <= ACL_MEMORIES'(1) << match_memory;
    end else begin
      read_request_q <= read_request_q & ~read_accept;
      read_wait_q    <= read_wait_q & ~read_return;
    end
  end

  // visibility under the new generation, free ways and the slot choice
  dmt_acl_slot_check u_slot_check (
      .clk                      (clk),
      .aclupd_check_clear       (state_q == ACL_HASH),
      .aclupd_check_return      (read_return & {ACL_MEMORIES{state_q == ACL_READ}}),
      .aclupd_check_capture     (state_q == ACL_COMPARE),
      .aclupd_check_key         (masked_key_q),
      .aclupd_check_mask        (rule_mask),
      .aclupd_check_ways        (table_rsp_entries),
      .aclupd_check_stash       (table_stash),
      .aclupd_check_stash_mask  (table_stash_mask),
      .check_aclupd_way_match   (way_match),
      .check_aclupd_stash_match (stash_match),
      .check_aclupd_any_free    (any_free),
      .check_aclupd_stash_free  (stash_free),
      .check_aclupd_free_memory (free_memory),
      .check_aclupd_free_way    (free_way),
      .check_aclupd_free_stash  (free_stash),
      .check_aclupd_match_memory(match_memory),
      .check_aclupd_match_way   (match_way),
      .check_aclupd_match_stash (match_stash)
  );

  assign any_match = way_match != '0 || stash_match != '0;

  // a delete reads its bucket a second time and keeps the matching way
  always_ff @(posedge clk) begin
    if (state_q == ACL_FETCH && read_return[target_memory_q]) begin
      found_entry_q <= table_rsp_entries[target_memory_q][target_way_q];
    end else if (state_q == ACL_CHOOSE) begin
      found_entry_q <= table_stash[match_stash];
    end
  end

  // state machine
  assign write_accept = state_q == ACL_WRITE && table_ready[target_memory_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACL_IDLE;
    end else begin
      case (state_q)
        ACL_IDLE: begin
          if (upd_acl_start) begin
            state_q <= ACL_CHECK;
          end
        end
        ACL_CHECK: begin
          if ((decode_class == CLASS_ADD || decode_class == CLASS_DELETE) && !log_full_q) begin
            state_q <= ACL_HASH;
          end else begin
            state_q <= ACL_FINISH;
          end
        end
        ACL_HASH: begin
          state_q <= ACL_READ;
        end
        ACL_READ: begin
          if ((read_wait_q & ~read_return) == '0) begin
            state_q <= ACL_COMPARE;
          end
        end
        ACL_COMPARE: begin
          state_q <= ACL_CHOOSE;
        end
        ACL_CHOOSE: begin
          if (class_q == CLASS_DELETE) begin
            if (way_match != '0) begin
              state_q <= ACL_FETCH;
            end else if (stash_match != '0) begin
              state_q <= ACL_BUILD;
            end else begin
              state_q <= ACL_FINISH;
            end
          end else if (any_match) begin
            state_q <= ACL_FINISH;
          end else if (any_free) begin
            state_q <= ACL_WRITE;
          end else if (stash_free) begin
            state_q <= ACL_STASH_WRITE;
          end else begin
            state_q <= ACL_FINISH;
          end
        end
        ACL_FETCH: begin
          if ((read_wait_q & ~read_return) == '0) begin
            state_q <= ACL_BUILD;
          end
        end
        ACL_BUILD: begin
          state_q <= target_in_stash_q ? ACL_STASH_WRITE : ACL_WRITE;
        end
        ACL_WRITE: begin
          if (write_accept) begin
            state_q <= ACL_FINISH;
          end
        end
        ACL_STASH_WRITE: begin
          state_q <= ACL_FINISH;
        end
        ACL_FINISH: begin
          state_q <= ACL_IDLE;
        end
        default: begin
          state_q <= ACL_IDLE;
        end
      endcase
    end
  end

  // outcome and layout writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= STATUS_OK;
      cancel_q      <= 1'b0;
      fill_q        <= 1'b0;
      free_q        <= 1'b0;
      mask_write_q  <= 1'b0;
      owner_write_q <= 1'b0;
    end else begin
      mask_write_q  <= 1'b0;
      owner_write_q <= 1'b0;
      case (state_q)
        ACL_IDLE: begin
          status_q <= STATUS_OK;
          cancel_q <= 1'b0;
          fill_q   <= 1'b0;
          free_q   <= 1'b0;
        end
        ACL_CHECK: begin
          case (decode_class)
            CLASS_ADD, CLASS_DELETE: begin
              if (log_full_q) begin
                status_q <= STATUS_LOG_FULL;
              end
            end
            CLASS_MASK: begin
              if (table_mask_occupancy[rule_mask] != '0) begin
                status_q <= STATUS_BUSY;
              end else begin
                mask_write_q <= 1'b1;
              end
            end
            CLASS_OWNER: begin
              if (owner_busy) begin
                status_q <= STATUS_BUSY;
              end else begin
                owner_write_q <= 1'b1;
              end
            end
            default: begin
              status_q <= STATUS_BAD_COMMAND;
            end
          endcase
        end
        ACL_CHOOSE: begin
          if (class_q == CLASS_DELETE) begin
            if (!any_match) begin
              status_q <= STATUS_NOT_FOUND;
            end
          end else if (any_match) begin
            status_q <= STATUS_DUPLICATE;
          end else if (any_free || stash_free) begin
            fill_q <= 1'b1;
          end else begin
            status_q <= STATUS_TABLE_FULL;
          end
        end
        ACL_BUILD: begin
          cancel_q <= found_entry_q.flags.pending_add;
          free_q   <= found_entry_q.flags.pending_add;
        end
        default: begin
        end
      endcase
    end
  end

  // target slot, entry word and log record
  always_ff @(posedge clk) begin
    case (state_q)
      ACL_CHOOSE: begin
        if (class_q == CLASS_DELETE) begin
          target_in_stash_q <= way_match == '0;
          target_memory_q   <= match_memory;
          target_way_q      <= match_way;
          target_stash_q    <= match_stash;
        end else begin
          target_in_stash_q <= !any_free;
          target_memory_q <= free_memory;
          target_way_q <= free_way;
          target_stash_q <= free_stash;
          write_entry_q <= '{
              flags: FLAGS_PENDING_ADD,
              log_index: log_index_q,
              priority_value: new_rule.priority_value,
              rule_id: new_rule.rule_id,
              action: new_rule.action,
              key: new_rule.key
          };
          record_q <= rule_record(
              1'b0,
              table_q,
              !any_free,
              free_memory,
              bucket_q[free_memory],
              free_way,
              free_stash,
              rule_mask,
              new_rule
          );
        end
      end
      ACL_BUILD: begin
        cancel_index_q <= found_entry_q.log_index;
        if (found_entry_q.flags.pending_add) begin
          write_entry_q <= '0;
          record_q      <= '0;
        end else begin
          write_entry_q <= found_entry_q;
          write_entry_q.flags <= FLAGS_PENDING_DELETE;
          write_entry_q.log_index <= log_index_q;
          record_q <= rule_record(
              1'b1,
              table_q,
              target_in_stash_q,
              target_memory_q,
              bucket_q[target_memory_q],
              target_way_q,
              target_stash_q,
              rule_mask,
              rule_t'(found_entry_q[RULE_W-1:0])
          );
        end
      end
      default: begin
      end
    endcase
  end

  // layout commands: a mask or memory that holds a rule is busy
  assign owner_now = acl_upd_owners[table_q][owner_argument.memory];
  assign owner_busy = table_memory_occupancy[owner_argument.memory] != '0 ||
      (owner_now.owned && table_mask_occupancy[owner_now.mask] != '0);

  // The layout fields get registers of their own, loaded with the write
  // pulse, because the command register also feeds the decode and the
  // engines spread these fields over every memory.
  always_ff @(posedge clk) begin
    if (state_q == ACL_CHECK) begin
      layout_mask_index_q   <= rule_mask;
      layout_mask_value_q   <= command_key;
      layout_owner_memory_q <= owner_argument.memory;
      layout_owner_q        <= '{owned: !owner_argument.unowned, mask: owner_argument.mask};
    end
  end

  for (genvar t = 0; t < ACL_TABLES; t++) begin : g_layout
    assign upd_acl_mask_write[t] = mask_write_q && table_q == table_index_t'(t);
    assign upd_acl_mask_index[t] = layout_mask_index_q;
    assign upd_acl_mask_value[t] = layout_mask_value_q;
    assign upd_acl_owner_write[t] = owner_write_q && table_q == table_index_t'(t);
    assign upd_acl_owner_memory[t] = layout_owner_memory_q;
    assign upd_acl_owner[t] = layout_owner_q;
  end

  // maintenance requests
  always_comb begin
    command_req_valid = '0;
    if (state_q == ACL_READ || state_q == ACL_FETCH) begin
      command_req_valid = read_request_q;
    end else if (state_q == ACL_WRITE) begin
      command_req_valid = ACL_MEMORIES'(1) << target_memory_q;
    end
  end

  dmt_acl_router u_router (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .aclupd_router_table           (table_q),
      .aclupd_router_req_valid       (command_req_valid),
      .router_aclupd_req_ready       (table_ready),
      .aclupd_router_req_write       (state_q == ACL_WRITE),
      .aclupd_router_req_bucket      (bucket_q),
      .aclupd_router_req_way_enable  (ACL_WAYS'(1) << target_way_q),
      .aclupd_router_req_entry       (write_entry_q),
      .router_aclupd_rsp_valid       (table_rsp_valid),
      .router_aclupd_rsp_entries     (table_rsp_entries),
      .aclupd_router_stash_write     (state_q == ACL_STASH_WRITE),
      .aclupd_router_stash_index     (target_stash_q),
      .aclupd_router_stash_entry     (write_entry_q),
      .router_aclupd_stash           (table_stash),
      .router_aclupd_stash_mask      (table_stash_mask),
      .aclupd_router_mask            (rule_mask),
      .aclupd_router_fill            (fill_q),
      .aclupd_router_free            (free_q),
      .router_aclupd_mask_occupancy  (table_mask_occupancy),
      .router_aclupd_memory_occupancy(table_memory_occupancy),
      .upd_acl_walk_valid            (upd_acl_walk_valid),
      .acl_upd_walk_ready            (acl_upd_walk_ready),
      .upd_acl_walk_write            (upd_acl_walk_write),
      .upd_acl_req_valid             (upd_acl_req_valid),
      .acl_upd_req_ready             (acl_upd_req_ready),
      .upd_acl_req_write             (upd_acl_req_write),
      .upd_acl_req_bucket            (upd_acl_req_bucket),
      .upd_acl_req_way_enable        (upd_acl_req_way_enable),
      .upd_acl_req_entry             (upd_acl_req_entry),
      .acl_upd_rsp_valid             (acl_upd_rsp_valid),
      .acl_upd_rsp_entries           (acl_upd_rsp_entries),
      .upd_acl_stash_write           (upd_acl_stash_write),
      .upd_acl_stash_index           (upd_acl_stash_index),
      .upd_acl_stash_mask            (upd_acl_stash_mask),
      .upd_acl_stash_entry           (upd_acl_stash_entry),
      .acl_upd_stash                 (acl_upd_stash),
      .acl_upd_stash_mask            (acl_upd_stash_mask),
      .acl_upd_owners                (acl_upd_owners),
      .acl_upd_occupancy             (acl_upd_occupancy),
      .acl_upd_mask_occupancy        (acl_upd_mask_occupancy)
  );

  assign operation_idle = state_q == ACL_IDLE;
  assign operation_choose = state_q == ACL_CHOOSE;

  // completion
  assign acl_upd_done = state_q == ACL_FINISH;
  assign acl_upd_status = status_q;
  assign acl_upd_log_append = state_q == ACL_FINISH && status_q == STATUS_OK &&
      (class_q == CLASS_ADD || class_q == CLASS_DELETE);
  assign acl_upd_log_record = record_q;
  assign acl_upd_cancel = state_q == ACL_FINISH && cancel_q;
  assign acl_upd_cancel_index = cancel_index_q;

endmodule
