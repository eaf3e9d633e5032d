module dmt_acl_memory
  import dmt_pkg::*;
#(
    parameter int unsigned MEMORY_INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // clear after reset
    input  logic                    init_memory_clear,
    input  logic [ACL_BUCKET_W-1:0] init_memory_bucket,
    input  logic                    init_memory_done_next,
    output logic                    memory_init_ready,

    // layout
    input  logic                              layout_memory_mask_write,
    input  logic       [ACL_MASK_INDEX_W-1:0] layout_memory_mask_index,
    input  logic       [       ACL_KEY_W-1:0] layout_memory_mask_value,
    input  logic                              layout_memory_owner_write,
    input  acl_owner_t                        layout_memory_owner,
    input  logic       [       ACL_KEY_W-1:0] layout_memory_owner_mask,
    output acl_owner_t                        memory_layout_owner,

    // lookup
    input  logic [ACL_KEY_W-1:0] lookup_memory_key_s0,
    input  logic                 lookup_memory_valid_s1,
    input  logic                 lookup_memory_valid_s2,
    input  logic                 lookup_memory_committed_s4,
    input  logic [ACL_KEY_W-1:0] lookup_memory_key_s3,
    output logic                 memory_lookup_read_s2,
    output logic [ ACL_WAYS-1:0] memory_lookup_way_hit_s4,

    output logic                         memory_priority_hit_s5,
    output logic    [ACL_PRIORITY_W-1:0] memory_priority_value_s5,
    output logic    [ ACL_RULE_ID_W-1:0] memory_priority_rule_id_s5,
    output action_t                      memory_priority_action_s5,

    // maintenance port
    input  logic                          upd_acl_req_valid,
    output logic                          acl_upd_req_ready,
    input  logic                          upd_acl_req_write,
    input  logic       [ACL_BUCKET_W-1:0] upd_acl_req_bucket,
    input  logic       [    ACL_WAYS-1:0] upd_acl_req_way_enable,
    input  acl_entry_t                    upd_acl_req_entry,
    output logic                          acl_upd_rsp_valid,
    output acl_entry_t [    ACL_WAYS-1:0] acl_upd_rsp_entries
);

  localparam int unsigned ENTRY_W = $bits(acl_entry_t);
  localparam int unsigned HASH_FUNCTION_BASE = 2;

  // layout
  acl_owner_t                        owner_q;
  logic                              owned_next;
  logic       [       ACL_KEY_W-1:0] memory_mask_q;

  // lookup
  logic       [       ACL_KEY_W-1:0] masked_key_s1;
  logic       [    ACL_BUCKET_W-1:0] hash_bucket_s1;
  logic       [    ACL_BUCKET_W-1:0] bucket_s2;
  logic                              read_s2;
  logic                              read_s3;
  logic                              read_s4;
  logic       [       ACL_KEY_W-1:0] masked_key_s4;
  acl_entry_t [        ACL_WAYS-1:0] way_entry_s4;
  logic       [        ACL_WAYS-1:0] way_match_s4;
  logic       [        ACL_WAYS-1:0] way_hit_s4;
  logic                              hit_s4;
  logic       [  ACL_PRIORITY_W-1:0] priority_s4;
  logic       [   ACL_RULE_ID_W-1:0] rule_id_s4;
  action_t                           action_s4;

  // arbiter and memory
  logic                              maint_valid;
  logic                              maint_write;
  logic       [    ACL_BUCKET_W-1:0] maint_bucket;
  logic       [        ACL_WAYS-1:0] maint_way_enable;
  logic       [ACL_WAYS*ENTRY_W-1:0] maint_write_data;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              arb_maint_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              lookup_free_next;
  logic                              lookup_free_q;
  logic                              maint_ready_q;
  logic                              ram_request;
  logic                              ram_write;
  logic       [    ACL_BUCKET_W-1:0] ram_bucket;
  logic       [        ACL_WAYS-1:0] ram_way_enable;
  logic       [ACL_WAYS*ENTRY_W-1:0] ram_write_data;
  logic       [ACL_WAYS*ENTRY_W-1:0] ram_read_data;

  // owner and the owner's mask, both written only while the memory holds no rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
    end else if (layout_memory_owner_write) begin
      owner_q <= layout_memory_owner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_mask_q <= '0;
    end else if (layout_memory_owner_write) begin
      memory_mask_q <= layout_memory_owner.owned ? layout_memory_owner_mask : '0;
    end else if (layout_memory_mask_write && owner_q.owned &&
                 owner_q.mask == layout_memory_mask_index) begin
      memory_mask_q <= layout_memory_mask_value;
    end
  end

  assign memory_layout_owner = owner_q;

  // Every memory registers its own masked key, which keeps the fanout of a
  // key bit inside the hash stage down to the few xor trees of one memory.
  // The register loads in every cycle, because the lookup start arrives late
  // from the ACL control unit and the hash is taken only in s1 of a lookup.
  always_ff @(posedge clk) begin
    masked_key_s1 <= lookup_memory_key_s0 & memory_mask_q;
  end

  // stage 1: hash of the masked key

  dmt_hash #(
      .KEY_W   (ACL_KEY_W),
      .INDEX_W (ACL_BUCKET_W),
      .FUNCTION(HASH_FUNCTION_BASE + MEMORY_INDEX)
  ) u_hash (
      .hash_key  (masked_key_s1),
      .hash_index(hash_bucket_s1)
  );

  always_ff @(posedge clk) begin
    if (lookup_memory_valid_s1) begin
      bucket_s2 <= hash_bucket_s1;
    end
  end

  // stage 2: read issue, only for an owned memory
  assign read_s2 = lookup_memory_valid_s2 && owner_q.owned;
  assign memory_lookup_read_s2 = read_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s3 <= 1'b0;
      read_s4 <= 1'b0;
    end else begin
      read_s3 <= read_s2;
      read_s4 <= read_s3;
    end
  end

  // the clear owns the maintenance side until the table opens
  always_comb begin
    if (init_memory_clear) begin
      maint_valid      = 1'b1;
      maint_write      = 1'b1;
      maint_bucket     = init_memory_bucket;
      maint_way_enable = '1;
      maint_write_data = '0;
    end else begin
      maint_valid      = upd_acl_req_valid;
      maint_write      = upd_acl_req_write;
      maint_bucket     = upd_acl_req_bucket;
      maint_way_enable = upd_acl_req_way_enable;
      maint_write_data = {ACL_WAYS{upd_acl_req_entry}};
    end
  end

  // The lookup read of the next cycle is known from s1 and the owner written
  // now, so both readies leave the unit from registers. They equal the
  // arbiter's ready, the maintenance one after the clear and the clear one
  // while no lookup runs.
  assign owned_next = layout_memory_owner_write ? layout_memory_owner.owned : owner_q.owned;
  assign lookup_free_next = !(lookup_memory_valid_s1 && owned_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_free_q <= 1'b1;
      maint_ready_q <= 1'b0;
    end else begin
      lookup_free_q <= lookup_free_next;
      maint_ready_q <= init_memory_done_next && lookup_free_next;
    end
  end

  assign memory_init_ready = lookup_free_q;
  assign acl_upd_req_ready = maint_ready_q;

  dmt_slot_arbiter #(
      .ADDRESS_W  (ACL_BUCKET_W),
      .LANES      (ACL_WAYS),
      .LANE_W     (ENTRY_W),
      .READ_CYCLES(MAINT_READ_CYCLES)
  ) u_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_arb_clear       (init_memory_clear),
      .lookup_arb_read      (read_s2),
      .lookup_arb_address   (bucket_s2),
      .maint_arb_valid      (maint_valid),
      .arb_maint_ready      (arb_maint_ready),
      .maint_arb_write      (maint_write),
      .maint_arb_address    (maint_bucket),
      .maint_arb_lane_enable(maint_way_enable),
      .maint_arb_write_data (maint_write_data),
      .arb_maint_rsp_valid  (acl_upd_rsp_valid),
      .arb_ram_request      (ram_request),
      .arb_ram_write        (ram_write),
      .arb_ram_address      (ram_bucket),
      .arb_ram_lane_enable  (ram_way_enable),
      .arb_ram_write_data   (ram_write_data)
  );

  dmt_ram_sp #(
      .DEPTH (ACL_BUCKETS),
      .LANE_W(ENTRY_W),
      .LANES (ACL_WAYS)
  ) u_ram (
      .clk            (clk),
      .ram_request    (ram_request),
      .ram_write      (ram_write),
      .ram_address    (ram_bucket),
      .ram_lane_enable(ram_way_enable),
      .ram_write_data (ram_write_data),
      .ram_read_data  (ram_read_data)
  );

  assign way_entry_s4 = ram_read_data;
  assign acl_upd_rsp_entries = ram_read_data;

  // stage 4: flag check and compare of every way against the masked key
  assign masked_key_s4 = lookup_memory_key_s3 & memory_mask_q;

  for (genvar way = 0; way < ACL_WAYS; way++) begin : g_way
    dmt_em_match #(
        .KEY_W(ACL_KEY_W)
    ) u_match (
        .entry_flags     (way_entry_s4[way].flags),
        .entry_key       (way_entry_s4[way].key),
        .lookup_key      (masked_key_s4),
        .lookup_committed(lookup_memory_committed_s4),
        .entry_match     (way_match_s4[way])
    );
  end

  assign way_hit_s4 = way_match_s4 & {ACL_WAYS{read_s4}};
  assign memory_lookup_way_hit_s4 = way_hit_s4;
  assign hit_s4 = |way_hit_s4;

  // a mask has at most one visible rule per key, so the ways fold by a one-hot or
  always_comb begin
    priority_s4 = '0;
    rule_id_s4  = '0;
    action_s4   = '0;
    for (int way = 0; way < ACL_WAYS; way++) begin
      priority_s4 = priority_s4 | (way_entry_s4[way].priority_value & {ACL_PRIORITY_W{way_match_s4[way]}});
      rule_id_s4 = rule_id_s4 | (way_entry_s4[way].rule_id & {ACL_RULE_ID_W{way_match_s4[way]}});
      action_s4 = action_s4 | (way_entry_s4[way].action & {ACTION_W{way_match_s4[way]}});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      memory_priority_hit_s5 <= 1'b0;
    end else begin
      memory_priority_hit_s5 <= hit_s4;
    end
  end

  // The fields load on every read, as zeros on a miss, because the late hit
  // could not also steer all their enables. The read gate is left out of the
  // fold for the same reason.
  always_ff @(posedge clk) begin
    if (read_s4) begin
      memory_priority_value_s5   <= priority_s4;
      memory_priority_rule_id_s5 <= rule_id_s4;
      memory_priority_action_s5  <= action_s4;
    end
  end

endmodule
