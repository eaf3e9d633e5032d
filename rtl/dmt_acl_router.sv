module dmt_acl_router
  import dmt_pkg::*;
#(
    localparam int unsigned ACL_TABLES = 2,
    localparam int unsigned TABLE_INDEX_W = $clog2(ACL_TABLES),
    localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH),
    localparam int unsigned OCCUPANCY_W = 16,
    localparam int unsigned MEMORY_OCCUPANCY_W = $clog2(ACL_BUCKETS * ACL_WAYS + 1)
) (
    input logic clk,
    input logic rst_n,

    // operation side, on the table it names
    input  logic       [TABLE_INDEX_W-1:0]                       aclupd_router_table,
    input  logic       [ ACL_MEMORIES-1:0]                       aclupd_router_req_valid,
    output logic       [ ACL_MEMORIES-1:0]                       router_aclupd_req_ready,
    input  logic                                                 aclupd_router_req_write,
    input  logic       [ ACL_MEMORIES-1:0][    ACL_BUCKET_W-1:0] aclupd_router_req_bucket,
    input  logic       [     ACL_WAYS-1:0]                       aclupd_router_req_way_enable,
    input  acl_entry_t                                           aclupd_router_req_entry,
    output logic       [ ACL_MEMORIES-1:0]                       router_aclupd_rsp_valid,
    output acl_entry_t [ ACL_MEMORIES-1:0][        ACL_WAYS-1:0] router_aclupd_rsp_entries,
    input  logic                                                 aclupd_router_stash_write,
    input  logic       [STASH_INDEX_W-1:0]                       aclupd_router_stash_index,
    input  acl_entry_t                                           aclupd_router_stash_entry,
    output acl_entry_t [    ACL_STASH-1:0]                       router_aclupd_stash,
    output logic       [    ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] router_aclupd_stash_mask,

    // the operation's rule: its mask, and whether its write fills or frees a slot
    input logic [ACL_MASK_INDEX_W-1:0] aclupd_router_mask,
    input logic                        aclupd_router_fill,
    input logic                        aclupd_router_free,

    // fill of the operation's table
    output logic [   ACL_MASKS-1:0][       OCCUPANCY_W-1:0] router_aclupd_mask_occupancy,
    output logic [ACL_MEMORIES-1:0][MEMORY_OCCUPANCY_W-1:0] router_aclupd_memory_occupancy,

    // sweep and rollback writes; the update engine has judged their kind
    input  logic        upd_acl_walk_valid,
    output logic        acl_upd_walk_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_write_t upd_acl_walk_write,
    /* verilator lint_on UNUSEDSIGNAL */

    // engines
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_valid,
    input  logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   acl_upd_req_ready,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_write,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] upd_acl_req_bucket,
    output logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0][    ACL_WAYS-1:0] upd_acl_req_way_enable,
    output acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   upd_acl_req_entry,
    input  logic       [ACL_TABLES-1:0][ACL_MEMORIES-1:0]                   acl_upd_rsp_valid,
    input  acl_entry_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0][    ACL_WAYS-1:0] acl_upd_rsp_entries,

    output logic [ACL_TABLES-1:0] upd_acl_stash_write,
    output logic [ACL_TABLES-1:0][STASH_INDEX_W-1:0] upd_acl_stash_index,
    output logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] upd_acl_stash_mask,
    output acl_entry_t [ACL_TABLES-1:0] upd_acl_stash_entry,
    input acl_entry_t [ACL_TABLES-1:0][ACL_STASH-1:0] acl_upd_stash,
    input logic [ACL_TABLES-1:0][ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,
    input acl_owner_t [ACL_TABLES-1:0][ACL_MEMORIES-1:0] acl_upd_owners,

    // fill of both tables, pending rules included
    output logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0]                  acl_upd_occupancy,
    output logic [ACL_TABLES-1:0][  ACL_MASKS-1:0][OCCUPANCY_W-1:0] acl_upd_mask_occupancy
);

  localparam int unsigned RULE_W = ACL_PRIORITY_W + ACL_RULE_ID_W + ACTION_W + ACL_KEY_W;
  localparam int unsigned WAY_INDEX_W = $clog2(ACL_WAYS);

  typedef logic [TABLE_INDEX_W-1:0] table_index_t;

  // a sweep or rollback write as the walk buffer holds it
  typedef struct packed {
    table_index_t                  table_index;
    logic                          in_stash;
    logic [ACL_MEMORY_INDEX_W-1:0] memory;
    logic [ACL_BUCKET_W-1:0]       bucket;
    logic [STASH_INDEX_W-1:0]      slot;
    logic                          active;
    logic [RULE_W-1:0]             rule;
  } walk_buffer_t;

  // walk buffer
  walk_buffer_t walk_buffer_next;
  walk_buffer_t walk_buffer_q;
  logic walk_buffer_empty_q;
  logic walk_buffer_move;
  logic [STASH_INDEX_W-1:0] walk_slot;
  logic [ACL_WAYS-1:0] walk_way_enable;
  logic [ACL_MASK_INDEX_W-1:0] walk_mask;
  acl_entry_t walk_entry;
  logic [ACL_MASK_INDEX_W-1:0] walk_free_mask;

  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] aclupd_select;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] walk_select;
  logic [ACL_TABLES-1:0] aclupd_stash_select;
  logic [ACL_TABLES-1:0] walk_stash_select;
  logic [ACL_TABLES-1:0] aclupd_write_accept;
  logic [ACL_TABLES-1:0] walk_accept;
  logic [ACL_TABLES-1:0] walk_frees;

  logic [ACL_TABLES-1:0][OCCUPANCY_W-1:0] occupancy_q;
  logic [ACL_TABLES-1:0][ACL_MASKS-1:0][OCCUPANCY_W-1:0] mask_occupancy_q;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][MEMORY_OCCUPANCY_W-1:0] memory_occupancy_q;
  logic [ACL_MEMORIES-1:0] aclupd_target;

  // request registers in front of the engines
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] next_write;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] next_bucket;
  logic [ACL_TABLES-1:0][ACL_WAYS-1:0] next_way_enable;
  acl_entry_t [ACL_TABLES-1:0] next_entry;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] request_load;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] request_taken;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] request_free;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] aclupd_ready;
  logic [ACL_TABLES-1:0] write_fields_free;
  logic [ACL_TABLES-1:0] aclupd_table_idle;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] aclupd_load;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] walk_load;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] request_valid_q;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0] request_write_q;
  logic [ACL_TABLES-1:0][ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] request_bucket_q;
  logic [ACL_TABLES-1:0][ACL_WAYS-1:0] request_way_enable_q;
  acl_entry_t [ACL_TABLES-1:0] request_entry_q;

  logic [ACL_TABLES-1:0] walk_stash_load;
  logic [ACL_TABLES-1:0] stash_load;
  logic [ACL_TABLES-1:0] stash_write_q;
  logic [ACL_TABLES-1:0][STASH_INDEX_W-1:0] stash_index_q;
  logic [ACL_TABLES-1:0][ACL_MASK_INDEX_W-1:0] stash_mask_q;
  acl_entry_t [ACL_TABLES-1:0] stash_entry_q;

  // response registers of the operation's table
  logic [ACL_MEMORIES-1:0] response_valid_q;
  acl_entry_t [ACL_MEMORIES-1:0][ACL_WAYS-1:0] response_entries_q;

  // Walk writes carry the rule in entry bits 434:0 and write it active unless
  // the whole entry is zero; a rule always has a goto table above zero, so the
  // two never meet. A stash record keeps the rule's mask in bucket bits 2:0.
  always_comb begin
    walk_buffer_next.table_index = table_index_t'(upd_acl_walk_write.em_table);
    walk_buffer_next.in_stash = upd_acl_walk_write.in_stash;
    walk_buffer_next.memory = upd_acl_walk_write.bucket[ACL_BUCKET_W+:ACL_MEMORY_INDEX_W];
    walk_buffer_next.bucket = upd_acl_walk_write.bucket[ACL_BUCKET_W-1:0];
    walk_buffer_next.slot = upd_acl_walk_write.slot;
    walk_buffer_next.active = upd_acl_walk_write.entry != '0;
    walk_buffer_next.rule = upd_acl_walk_write.entry[RULE_W-1:0];
  end

  // The walk ready is the empty flag of the buffer, a register, so that no
  // ready of the engines reaches the walk skid. The buffer data loads in every
  // cycle in which the buffer is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_buffer_empty_q <= 1'b1;
    end else if (walk_buffer_empty_q) begin
      walk_buffer_empty_q <= !upd_acl_walk_valid;
    end else begin
      walk_buffer_empty_q <= walk_buffer_move;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_buffer_empty_q) begin
      walk_buffer_q <= walk_buffer_next;
    end
  end

  assign acl_upd_walk_ready = walk_buffer_empty_q;

  assign walk_slot = walk_buffer_q.slot;
  assign walk_way_enable = ACL_WAYS'(1) << walk_slot[WAY_INDEX_W-1:0];
  assign walk_mask = walk_buffer_q.bucket[ACL_MASK_INDEX_W-1:0];

  always_comb begin
    walk_entry = '0;
    walk_entry[RULE_W-1:0] = walk_buffer_q.rule;
    walk_entry.flags = walk_buffer_q.active ? FLAGS_ACTIVE : FLAGS_EMPTY;
  end

  // Every request is registered here and the engine sees only flops, so no
  // decode of the update unit reaches a RAM pin. A memory register takes a new
  // request once its last one is taken. The write fields are shared by the
  // memories of a table, so a write waits until no other write is held. The
  // walk buffer hands its write on by the same rule, in a cycle in which the
  // operation side leaves the table alone.
  for (genvar t = 0; t < ACL_TABLES; t++) begin : g_table
    logic table_is_aclupd;
    logic table_is_walk;

    assign table_is_aclupd = aclupd_router_table == table_index_t'(t);
    assign table_is_walk = !walk_buffer_empty_q && walk_buffer_q.table_index == table_index_t'(t);

    assign write_fields_free[t] =
        (request_valid_q[t] & request_write_q[t] & ~request_taken[t]) == '0;
    assign aclupd_table_idle[t] = aclupd_select[t] == '0 && !aclupd_stash_select[t];

    for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_memory
      assign aclupd_select[t][j] = table_is_aclupd && aclupd_router_req_valid[j];
      assign walk_select[t][j] = table_is_walk && !walk_buffer_q.in_stash &&
          walk_buffer_q.memory == ACL_MEMORY_INDEX_W'(j);

      assign next_write[t][j] = aclupd_select[t][j] ? aclupd_router_req_write : 1'b1;
      assign next_bucket[t][j] = aclupd_select[t][j] ? aclupd_router_req_bucket[j] :
          walk_buffer_q.bucket;

      assign request_taken[t][j] = request_valid_q[t][j] && acl_upd_req_ready[t][j];
      assign request_free[t][j] = !request_valid_q[t][j] || request_taken[t][j];
      assign aclupd_ready[t][j] = request_free[t][j] &&
          (!aclupd_router_req_write || write_fields_free[t]);
      assign aclupd_load[t][j] = aclupd_select[t][j] && aclupd_ready[t][j];
      assign walk_load[t][j] = walk_select[t][j] && aclupd_table_idle[t] && request_free[t][j] &&
          write_fields_free[t];
      assign request_load[t][j] = aclupd_load[t][j] || walk_load[t][j];
    end

    assign next_way_enable[t] = aclupd_select[t] != '0 ? aclupd_router_req_way_enable :
        walk_way_enable;
    assign next_entry[t] = aclupd_select[t] != '0 ? aclupd_router_req_entry : walk_entry;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_valid_q[t] <= '0;
      end else begin
        request_valid_q[t] <= request_load[t] | (request_valid_q[t] & ~request_taken[t]);
      end
    end

    for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_request
      always_ff @(posedge clk) begin
        if (request_load[t][j]) begin
          request_write_q[t][j]  <= next_write[t][j];
          request_bucket_q[t][j] <= next_bucket[t][j];
        end
      end
    end

    always_ff @(posedge clk) begin
      if ((request_load[t] & next_write[t]) != '0) begin
        request_way_enable_q[t] <= next_way_enable[t];
        request_entry_q[t]      <= next_entry[t];
      end
    end

    assign upd_acl_req_valid[t] = request_valid_q[t];
    assign upd_acl_req_write[t] = request_write_q[t];
    assign upd_acl_req_bucket[t] = request_bucket_q[t];
    assign upd_acl_req_way_enable[t] = {ACL_MEMORIES{request_way_enable_q[t]}};
    assign upd_acl_req_entry[t] = {ACL_MEMORIES{request_entry_q[t]}};

    // A walk stash write waits until no memory write of its table is held
    // past this cycle, so a stash write and a memory write never reach the
    // engine in one cycle.
    assign aclupd_stash_select[t] = table_is_aclupd && aclupd_router_stash_write;
    assign walk_stash_select[t] = table_is_walk && walk_buffer_q.in_stash;
    assign walk_stash_load[t] = walk_stash_select[t] && aclupd_table_idle[t] &&
        write_fields_free[t];
    assign stash_load[t] = aclupd_stash_select[t] || walk_stash_load[t];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stash_write_q[t] <= 1'b0;
      end else begin
        stash_write_q[t] <= stash_load[t];
      end
    end

    always_ff @(posedge clk) begin
      if (stash_load[t]) begin
        stash_index_q[t] <= aclupd_stash_select[t] ? aclupd_router_stash_index : walk_slot;
        stash_mask_q[t]  <= aclupd_stash_select[t] ? aclupd_router_mask : walk_mask;
        stash_entry_q[t] <= aclupd_stash_select[t] ? aclupd_router_stash_entry : walk_entry;
      end
    end

    assign upd_acl_stash_write[t] = stash_write_q[t];
    assign upd_acl_stash_index[t] = stash_index_q[t];
    assign upd_acl_stash_mask[t] = stash_mask_q[t];
    assign upd_acl_stash_entry[t] = stash_entry_q[t];

    assign aclupd_write_accept[t] = aclupd_stash_select[t] ||
        (aclupd_router_req_write && (aclupd_select[t] & aclupd_ready[t]) != '0);
    assign walk_accept[t] = walk_stash_load[t] || walk_load[t] != '0;

    // A freed slot counts when the buffer takes its write, so that a layout
    // command judged right after the walk sees the count without it.
    assign walk_frees[t] = walk_buffer_empty_q && upd_acl_walk_valid &&
        walk_buffer_next.table_index == table_index_t'(t) && !walk_buffer_next.active;
  end

  assign walk_buffer_move = walk_accept != '0;

  // read data of the operation's table, registered before its compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= '0;
    end else begin
      response_valid_q <= acl_upd_rsp_valid[aclupd_router_table];
    end
  end

  for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_response
    always_ff @(posedge clk) begin
      if (acl_upd_rsp_valid[aclupd_router_table][j]) begin
        response_entries_q[j] <= acl_upd_rsp_entries[aclupd_router_table][j];
      end
    end
  end

  // operation view of its table
  assign router_aclupd_req_ready = aclupd_ready[aclupd_router_table];
  assign router_aclupd_rsp_valid = response_valid_q;
  assign router_aclupd_rsp_entries = response_entries_q;
  assign router_aclupd_stash = acl_upd_stash[aclupd_router_table];
  assign router_aclupd_stash_mask = acl_upd_stash_mask[aclupd_router_table];
  assign router_aclupd_mask_occupancy = mask_occupancy_q[aclupd_router_table];
  assign router_aclupd_memory_occupancy = memory_occupancy_q[aclupd_router_table];

  // the memory an operation writes
  assign aclupd_target = aclupd_router_req_valid & {ACL_MEMORIES{aclupd_router_req_write}};

  // mask of a slot the walk empties, known from the memory owner or the stash slot
  always_comb begin
    walk_free_mask = '0;
    for (int t = 0; t < ACL_TABLES; t++) begin
      if (walk_buffer_next.table_index == table_index_t'(t)) begin
        walk_free_mask = walk_buffer_next.in_stash ?
            acl_upd_stash_mask[t][walk_buffer_next.slot] :
            acl_upd_owners[t][walk_buffer_next.memory].mask;
      end
    end
  end

  // occupancy: a slot that turns non-empty counts up, one that turns empty
  // counts down. A walk write with flags set replaces a pending rule in place
  // and leaves the counts alone. The count enables are registered first, so
  // that no request decode of the update unit reaches the adders, and the
  // counts follow an accepted write one cycle later.
  for (genvar t = 0; t < ACL_TABLES; t++) begin : g_occupancy
    logic                    fill;
    logic                    free;
    logic                    fill_q;
    logic                    free_q;
    logic                    walk_free_q;
    logic [   ACL_MASKS-1:0] mask_fill;
    logic [   ACL_MASKS-1:0] mask_free;
    logic [   ACL_MASKS-1:0] mask_walk_free;
    logic [   ACL_MASKS-1:0] mask_fill_q;
    logic [   ACL_MASKS-1:0] mask_free_q;
    logic [   ACL_MASKS-1:0] mask_walk_free_q;
    logic [ACL_MEMORIES-1:0] memory_fill;
    logic [ACL_MEMORIES-1:0] memory_free;
    logic [ACL_MEMORIES-1:0] memory_walk_free;
    logic [ACL_MEMORIES-1:0] memory_fill_q;
    logic [ACL_MEMORIES-1:0] memory_free_q;
    logic [ACL_MEMORIES-1:0] memory_walk_free_q;

    assign fill = aclupd_write_accept[t] && aclupd_router_fill;
    assign free = aclupd_write_accept[t] && aclupd_router_free;

    for (genvar m = 0; m < ACL_MASKS; m++) begin : g_mask_event
      assign mask_fill[m] = fill && aclupd_router_mask == ACL_MASK_INDEX_W'(m);
      assign mask_free[m] = free && aclupd_router_mask == ACL_MASK_INDEX_W'(m);
      assign mask_walk_free[m] = walk_frees[t] && walk_free_mask == ACL_MASK_INDEX_W'(m);
    end

    for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_memory_event
      assign memory_fill[j] = fill && !aclupd_stash_select[t] && aclupd_target[j];
      assign memory_free[j] = free && !aclupd_stash_select[t] && aclupd_target[j];
      assign memory_walk_free[j] = walk_frees[t] && !walk_buffer_next.in_stash &&
          walk_buffer_next.memory == ACL_MEMORY_INDEX_W'(j);
    end

    // count enables
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q             <= 1'b0;
        free_q             <= 1'b0;
        walk_free_q        <= 1'b0;
        mask_fill_q        <= '0;
        mask_free_q        <= '0;
        mask_walk_free_q   <= '0;
        memory_fill_q      <= '0;
        memory_free_q      <= '0;
        memory_walk_free_q <= '0;
      end else begin
        fill_q             <= fill;
        free_q             <= free;
        walk_free_q        <= walk_frees[t];
        mask_fill_q        <= mask_fill;
        mask_free_q        <= mask_free;
        mask_walk_free_q   <= mask_walk_free;
        memory_fill_q      <= memory_fill;
        memory_free_q      <= memory_free;
        memory_walk_free_q <= memory_walk_free;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        occupancy_q[t] <= '0;
      end else if (fill_q || free_q || walk_free_q) begin
        occupancy_q[t] <= occupancy_q[t] + OCCUPANCY_W'(fill_q) - OCCUPANCY_W'(free_q) -
            OCCUPANCY_W'(walk_free_q);
      end
    end

    for (genvar m = 0; m < ACL_MASKS; m++) begin : g_mask
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_occupancy_q[t][m] <= '0;
        end else if (mask_fill_q[m] || mask_free_q[m] || mask_walk_free_q[m]) begin
          mask_occupancy_q[t][m] <= mask_occupancy_q[t][m] + OCCUPANCY_W'(mask_fill_q[m]) -
              OCCUPANCY_W'(mask_free_q[m]) - OCCUPANCY_W'(mask_walk_free_q[m]);
        end
      end
    end

    for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_memory_count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          memory_occupancy_q[t][j] <= '0;
        end else if (memory_fill_q[j] || memory_free_q[j] || memory_walk_free_q[j]) begin
          memory_occupancy_q[t][j] <= memory_occupancy_q[t][j] +
              MEMORY_OCCUPANCY_W'(memory_fill_q[j]) - MEMORY_OCCUPANCY_W'(memory_free_q[j]) -
              MEMORY_OCCUPANCY_W'(memory_walk_free_q[j]);
        end
      end
    end
  end

  assign acl_upd_occupancy = occupancy_q;
  assign acl_upd_mask_occupancy = mask_occupancy_q;

endmodule
