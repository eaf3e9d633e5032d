module dmt_acl_stash
  import dmt_pkg::*;
#(
    localparam int unsigned STASH_INDEX_W = $clog2(ACL_STASH)
) (
    input logic clk,
    input logic rst_n,

    // writes from the update engine, any cycle
    input  logic                                                    upd_acl_stash_write,
    input  logic       [   STASH_INDEX_W-1:0]                       upd_acl_stash_index,
    input  logic       [ACL_MASK_INDEX_W-1:0]                       upd_acl_stash_mask,
    input  acl_entry_t                                              upd_acl_stash_entry,
    input  logic       [       ACL_KEY_W-1:0]                       layout_stash_mask_value,
    output acl_entry_t [       ACL_STASH-1:0]                       acl_upd_stash,
    output logic       [       ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] acl_upd_stash_mask,

    // lookup
    input  logic                                       lookup_stash_valid_s2,
    input  logic [ACL_KEY_W-1:0]                       lookup_stash_key_s2,
    input  logic                                       lookup_stash_committed_s2,
    output logic [ACL_STASH-1:0]                       stash_lookup_match_s2,
    output logic [ACL_STASH-1:0]                       stash_lookup_match_s4,
    output logic [ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] stash_lookup_mask_s4,

    output logic    [ACL_MASKS-1:0]                     stash_priority_hit_s5,
    output logic    [ACL_MASKS-1:0][ACL_PRIORITY_W-1:0] stash_priority_value_s5,
    output logic    [ACL_MASKS-1:0][ ACL_RULE_ID_W-1:0] stash_priority_rule_id_s5,
    output action_t [ACL_MASKS-1:0]                     stash_priority_action_s5
);

  acl_entry_t   [ACL_STASH-1:0]                       entry_q;
  logic         [ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] mask_index_q;
  logic         [ACL_STASH-1:0][       ACL_KEY_W-1:0] mask_value_q;

  logic         [ACL_STASH-1:0]                       key_match_s2;
  logic         [ACL_STASH-1:0]                       key_match_s3;
  logic                                               committed_s3;
  logic         [ACL_STASH-1:0]                       visible_s3;
  logic         [ACL_STASH-1:0]                       match_s3;
  logic         [ACL_STASH-1:0]                       match_s4;

  // snapshot of the rule fields, taken with the compare and held two cycles
  logic         [ACL_STASH-1:0][  ACL_PRIORITY_W-1:0] snapshot_priority_s3;
  logic         [ACL_STASH-1:0][   ACL_RULE_ID_W-1:0] snapshot_rule_id_s3;
  action_t      [ACL_STASH-1:0]                       snapshot_action_s3;
  logic         [ACL_STASH-1:0][ACL_MASK_INDEX_W-1:0] snapshot_mask_s3;
  entry_flags_t [ACL_STASH-1:0]                       snapshot_flags_s3;

  logic         [ACL_MASKS-1:0]                       mask_hit_s4;
  logic         [ACL_MASKS-1:0][  ACL_PRIORITY_W-1:0] mask_priority_s4;
  logic         [ACL_MASKS-1:0][   ACL_RULE_ID_W-1:0] mask_rule_id_s4;
  action_t      [ACL_MASKS-1:0]                       mask_action_s4;

  // Every entry keeps a copy of its mask, loaded with the entry. A mask
  // changes only while it holds no rule, so the copy of a live entry never
  // goes stale, and the compare needs no mask multiplexer.
  for (genvar i = 0; i < ACL_STASH; i++) begin : g_entry
    logic write_hit;

    assign write_hit = upd_acl_stash_write && upd_acl_stash_index == STASH_INDEX_W'(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[i]      <= '0;
        mask_index_q[i] <= '0;
        mask_value_q[i] <= '0;
      end else if (write_hit) begin
        entry_q[i]      <= upd_acl_stash_entry;
        mask_index_q[i] <= upd_acl_stash_mask;
        mask_value_q[i] <= layout_stash_mask_value;
      end
    end

    // stage 2: key compare, in the cycle the memories are read
    dmt_em_match #(
        .KEY_W(ACL_KEY_W)
    ) u_match (
        .entry_flags     (FLAGS_ACTIVE),
        .entry_key       (entry_q[i].key),
        .lookup_key      (lookup_stash_key_s2 & mask_value_q[i]),
        .lookup_committed(1'b1),
        .entry_match     (key_match_s2[i])
    );
  end

  assign acl_upd_stash = entry_q;
  assign acl_upd_stash_mask = mask_index_q;
  assign stash_lookup_match_s2 = key_match_s2 & {ACL_STASH{lookup_stash_valid_s2}};

  // The flags and the flag owner parity of stage 2 are registered with the
  // key compare and applied in stage 3, so the parity port drives a register
  // and no compare tree.
  always_ff @(posedge clk) begin
    if (lookup_stash_valid_s2) begin
      committed_s3 <= lookup_stash_committed_s2;
    end
  end

  always_comb begin
    for (int i = 0; i < ACL_STASH; i++) begin
      visible_s3[i] = entry_visible(snapshot_flags_s3[i], committed_s3);
    end
  end

  assign match_s3 = key_match_s3 & visible_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_match_s3 <= '0;
      match_s4     <= '0;
    end else begin
      key_match_s3 <= stash_lookup_match_s2;
      match_s4     <= match_s3;
    end
  end

  // Lookups are at least two cycles apart, so the snapshot of stage 2 holds
  // through stage 4, where it is folded per mask.
  always_ff @(posedge clk) begin
    if (lookup_stash_valid_s2) begin
      for (int i = 0; i < ACL_STASH; i++) begin
        snapshot_priority_s3[i] <= entry_q[i].priority_value;
        snapshot_rule_id_s3[i]  <= entry_q[i].rule_id;
        snapshot_action_s3[i]   <= entry_q[i].action;
        snapshot_mask_s3[i]     <= mask_index_q[i];
        snapshot_flags_s3[i]    <= entry_q[i].flags;
      end
    end
  end

  assign stash_lookup_match_s4 = match_s4;
  assign stash_lookup_mask_s4  = snapshot_mask_s3;

  // stage 4: one-hot fold per mask
  always_comb begin
    mask_hit_s4      = '0;
    mask_priority_s4 = '0;
    mask_rule_id_s4  = '0;
    mask_action_s4   = '0;
    for (int m = 0; m < ACL_MASKS; m++) begin
      for (int i = 0; i < ACL_STASH; i++) begin
        if (match_s4[i] && snapshot_mask_s3[i] == ACL_MASK_INDEX_W'(m)) begin
          mask_hit_s4[m]      = 1'b1;
          mask_priority_s4[m] = mask_priority_s4[m] | snapshot_priority_s3[i];
          mask_rule_id_s4[m]  = mask_rule_id_s4[m] | snapshot_rule_id_s3[i];
          mask_action_s4[m]   = mask_action_s4[m] | snapshot_action_s3[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_priority_hit_s5 <= '0;
    end else begin
      stash_priority_hit_s5 <= mask_hit_s4;
    end
  end

  for (genvar m = 0; m < ACL_MASKS; m++) begin : g_mask
    always_ff @(posedge clk) begin
      if (mask_hit_s4[m]) begin
        stash_priority_value_s5[m]   <= mask_priority_s4[m];
        stash_priority_rule_id_s5[m] <= mask_rule_id_s4[m];
        stash_priority_action_s5[m]  <= mask_action_s4[m];
      end
    end
  end

endmodule
