module dmt_acl_engine
  import dmt_pkg::*;
#(
    localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH)
) (
    input logic clk,
    input logic rst_n,

    // lookup
    input logic                 seq_acl_lookup_valid,
    input logic                 seq_acl_gen_parity,
    input logic [ACL_KEY_W-1:0] kb_acl_key,
    input logic                 bundle_acl_flag_parity,

    output logic    acl_seq_hit,
    output action_t acl_seq_action,

    // maintenance ports, one per memory
    input  logic       [ACL_MEMORIES-1:0]                   upd_acl_req_valid,
    output logic       [ACL_MEMORIES-1:0]                   acl_upd_req_ready,
    input  logic       [ACL_MEMORIES-1:0]                   upd_acl_req_write,
    input  logic       [ACL_MEMORIES-1:0][ACL_BUCKET_W-1:0] upd_acl_req_bucket,
    input  logic       [ACL_MEMORIES-1:0][    ACL_WAYS-1:0] upd_acl_req_way_enable,
    input  acl_entry_t [ACL_MEMORIES-1:0]                   upd_acl_req_entry,
    output logic       [ACL_MEMORIES-1:0]                   acl_upd_rsp_valid,
    output acl_entry_t [ACL_MEMORIES-1:0][    ACL_WAYS-1:0] acl_upd_rsp_entries,

    // stash
    input  logic                                                    upd_acl_stash_write,
    input  logic       [   STASH_INDEX_W-1:0]                       upd_acl_stash_index,
    input  logic       [ACL_MASK_INDEX_W-1:0]                       upd_acl_stash_mask,
    input  acl_entry_t                                              upd_acl_stash_entry,
    output acl_entry_t [       ACL_STASH-1:0]                       acl_upd_stash,
    output logic       [       ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,

    // layout
    input  logic                                               upd_acl_mask_write,
    input  logic       [  ACL_MASK_INDEX_W-1:0]                upd_acl_mask_index,
    input  logic       [         ACL_KEY_W-1:0]                upd_acl_mask_value,
    input  logic                                               upd_acl_owner_write,
    input  logic       [ACL_MEMORY_INDEX_W-1:0]                upd_acl_owner_memory,
    input  acl_owner_t                                         upd_acl_owner,
    output logic       [         ACL_MASKS-1:0][ACL_KEY_W-1:0] acl_upd_masks,
    output acl_owner_t [      ACL_MEMORIES-1:0]                acl_upd_owners,

    output logic acl_init_done
);

  // memory clear after reset
  logic                                             init_memory_clear;
  logic    [ACL_BUCKET_W-1:0]                       init_memory_bucket;
  logic                                             init_memory_done_next;
  logic    [ACL_MEMORIES-1:0]                       memory_init_ready;

  // layout
  logic    [ACL_MEMORIES-1:0]                       layout_memory_owner_write;
  logic    [   ACL_KEY_W-1:0]                       layout_memory_owner_mask;
  acl_owner_t                                         layout_memory_owner;
  logic    [   ACL_KEY_W-1:0]                       layout_stash_mask_value;

  // lookup pipeline, stage s0 is the key stage
  logic                                             lookup_memory_valid_s1;
  logic                                             lookup_valid_s2;
  logic                                             lookup_memory_committed_s4;
  logic    [   ACL_KEY_W-1:0]                       lookup_memory_key_s3;
  logic    [   ACL_KEY_W-1:0]                       lookup_stash_key_s2;
  logic                                             lookup_stash_committed_s2;

  // memories
  logic    [ACL_MEMORIES-1:0]                       memory_hit_s5;
  logic    [ACL_MEMORIES-1:0][  ACL_PRIORITY_W-1:0] memory_priority_s5;
  logic    [ACL_MEMORIES-1:0][   ACL_RULE_ID_W-1:0] memory_rule_id_s5;
  action_t [ACL_MEMORIES-1:0]                       memory_action_s5;

  // stash
  logic    [   ACL_MASKS-1:0]                       stash_hit_s5;
  logic    [   ACL_MASKS-1:0][  ACL_PRIORITY_W-1:0] stash_priority_s5;
  logic    [   ACL_MASKS-1:0][   ACL_RULE_ID_W-1:0] stash_rule_id_s5;
  action_t [   ACL_MASKS-1:0]                       stash_action_s5;

  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ACL_MEMORIES-1:0]                       memory_read_s2;
  logic    [ACL_MEMORIES-1:0][        ACL_WAYS-1:0] memory_way_hit_s4;
  logic    [   ACL_STASH-1:0]                       stash_match_s2;
  logic    [   ACL_STASH-1:0]                       stash_match_s4;
  logic    [   ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] stash_mask_s4;
  logic    [   ACL_MASKS-1:0]                       mask_hit_s6;
  logic    [   ACL_MASKS-1:0][  ACL_PRIORITY_W-1:0] mask_priority_s6;
  logic    [   ACL_MASKS-1:0][   ACL_RULE_ID_W-1:0] mask_rule_id_s6;
  action_t [   ACL_MASKS-1:0]                       mask_action_s6;
  logic    [   ACL_MASKS-1:0]                       mask_win_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  // memory clear, masks, owner writes and the lookup pipeline
  dmt_acl_control u_control (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .seq_acl_lookup_valid      (seq_acl_lookup_valid),
      .seq_acl_gen_parity        (seq_acl_gen_parity),
      .kb_acl_key                (kb_acl_key),
      .bundle_acl_flag_parity    (bundle_acl_flag_parity),
      .lookup_memory_valid_s1    (lookup_memory_valid_s1),
      .lookup_engine_valid_s2    (lookup_valid_s2),
      .lookup_memory_committed_s4(lookup_memory_committed_s4),
      .lookup_memory_key_s3      (lookup_memory_key_s3),
      .lookup_stash_key_s2       (lookup_stash_key_s2),
      .lookup_stash_committed_s2 (lookup_stash_committed_s2),
      .memory_init_ready         (memory_init_ready),
      .init_memory_clear         (init_memory_clear),
      .init_memory_bucket        (init_memory_bucket),
      .init_memory_done_next     (init_memory_done_next),
      .acl_init_done             (acl_init_done),
      .upd_acl_stash_mask        (upd_acl_stash_mask),
      .upd_acl_mask_write        (upd_acl_mask_write),
      .upd_acl_mask_index        (upd_acl_mask_index),
      .upd_acl_mask_value        (upd_acl_mask_value),
      .upd_acl_owner_write       (upd_acl_owner_write),
      .upd_acl_owner_memory      (upd_acl_owner_memory),
      .upd_acl_owner             (upd_acl_owner),
      .acl_upd_masks             (acl_upd_masks),
      .layout_memory_owner_write (layout_memory_owner_write),
      .layout_memory_owner       (layout_memory_owner),
      .layout_memory_owner_mask  (layout_memory_owner_mask),
      .layout_stash_mask_value   (layout_stash_mask_value)
  );

  // memories
  for (genvar j = 0; j < ACL_MEMORIES; j++) begin : g_memory
    dmt_acl_memory #(
        .MEMORY_INDEX(j)
    ) u_memory (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .init_memory_clear         (init_memory_clear),
        .init_memory_bucket        (init_memory_bucket),
        .init_memory_done_next     (init_memory_done_next),
        .memory_init_ready         (memory_init_ready[j]),
        .layout_memory_mask_write  (upd_acl_mask_write),
        .layout_memory_mask_index  (upd_acl_mask_index),
        .layout_memory_mask_value  (upd_acl_mask_value),
        .layout_memory_owner_write (layout_memory_owner_write[j]),
        .layout_memory_owner       (layout_memory_owner),
        .layout_memory_owner_mask  (layout_memory_owner_mask),
        .memory_layout_owner       (acl_upd_owners[j]),
        .lookup_memory_key_s0      (kb_acl_key),
        .lookup_memory_valid_s1    (lookup_memory_valid_s1),
        .lookup_memory_valid_s2    (lookup_valid_s2),
        .lookup_memory_committed_s4(lookup_memory_committed_s4),
        .lookup_memory_key_s3      (lookup_memory_key_s3),
        .memory_lookup_read_s2     (memory_read_s2[j]),
        .memory_lookup_way_hit_s4  (memory_way_hit_s4[j]),
        .memory_priority_hit_s5    (memory_hit_s5[j]),
        .memory_priority_value_s5  (memory_priority_s5[j]),
        .memory_priority_rule_id_s5(memory_rule_id_s5[j]),
        .memory_priority_action_s5 (memory_action_s5[j]),
        .upd_acl_req_valid         (upd_acl_req_valid[j]),
        .acl_upd_req_ready         (acl_upd_req_ready[j]),
        .upd_acl_req_write         (upd_acl_req_write[j]),
        .upd_acl_req_bucket        (upd_acl_req_bucket[j]),
        .upd_acl_req_way_enable    (upd_acl_req_way_enable[j]),
        .upd_acl_req_entry         (upd_acl_req_entry[j]),
        .acl_upd_rsp_valid         (acl_upd_rsp_valid[j]),
        .acl_upd_rsp_entries       (acl_upd_rsp_entries[j])
    );
  end

  // stash
  dmt_acl_stash u_stash (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .upd_acl_stash_write      (upd_acl_stash_write),
      .upd_acl_stash_index      (upd_acl_stash_index),
      .upd_acl_stash_mask       (upd_acl_stash_mask),
      .upd_acl_stash_entry      (upd_acl_stash_entry),
      .layout_stash_mask_value  (layout_stash_mask_value),
      .acl_upd_stash            (acl_upd_stash),
      .acl_upd_stash_mask       (acl_upd_stash_mask),
      .lookup_stash_valid_s2    (lookup_valid_s2),
      .lookup_stash_key_s2      (lookup_stash_key_s2),
      .lookup_stash_committed_s2(lookup_stash_committed_s2),
      .stash_lookup_match_s2    (stash_match_s2),
      .stash_lookup_match_s4    (stash_match_s4),
      .stash_lookup_mask_s4     (stash_mask_s4),
      .stash_priority_hit_s5    (stash_hit_s5),
      .stash_priority_value_s5  (stash_priority_s5),
      .stash_priority_rule_id_s5(stash_rule_id_s5),
      .stash_priority_action_s5 (stash_action_s5)
  );

  // per-mask fold and winner
  dmt_acl_priority u_priority (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .layout_priority_owner     (acl_upd_owners),
      .memory_priority_hit_s5    (memory_hit_s5),
      .memory_priority_value_s5  (memory_priority_s5),
      .memory_priority_rule_id_s5(memory_rule_id_s5),
      .memory_priority_action_s5 (memory_action_s5),
      .stash_priority_hit_s5     (stash_hit_s5),
      .stash_priority_value_s5   (stash_priority_s5),
      .stash_priority_rule_id_s5 (stash_rule_id_s5),
      .stash_priority_action_s5  (stash_action_s5),
      .priority_mask_hit_s6      (mask_hit_s6),
      .priority_mask_value_s6    (mask_priority_s6),
      .priority_mask_rule_id_s6  (mask_rule_id_s6),
      .priority_mask_action_s6   (mask_action_s6),
      .priority_mask_win_s6      (mask_win_s6),
      .acl_seq_hit               (acl_seq_hit),
      .acl_seq_action            (acl_seq_action)
  );

endmodule
