module dmt_acl_control
  import dmt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // lookup
    input logic                 seq_acl_lookup_valid,
    input logic                 seq_acl_gen_parity,
    input logic [ACL_KEY_W-1:0] kb_acl_key,
    input logic                 bundle_acl_flag_parity,

    output logic                 lookup_memory_valid_s1,
    output logic                 lookup_engine_valid_s2,
    output logic                 lookup_memory_committed_s4,
    output logic [ACL_KEY_W-1:0] lookup_memory_key_s3,
    output logic [ACL_KEY_W-1:0] lookup_stash_key_s2,
    output logic                 lookup_stash_committed_s2,

    // memory clear after reset
    input  logic [ACL_MEMORIES-1:0] memory_init_ready,
    output logic                    init_memory_clear,
    output logic [ACL_BUCKET_W-1:0] init_memory_bucket,
    output logic                    init_memory_done_next,
    output logic                    acl_init_done,

    // layout
    input  logic [  ACL_MASK_INDEX_W-1:0]                upd_acl_stash_mask,
    input  logic                                         upd_acl_mask_write,
    input  logic [  ACL_MASK_INDEX_W-1:0]                upd_acl_mask_index,
    input  logic [         ACL_KEY_W-1:0]                upd_acl_mask_value,
    input  logic                                         upd_acl_owner_write,
    input  logic [ACL_MEMORY_INDEX_W-1:0]                upd_acl_owner_memory,
    input  acl_owner_t                                   upd_acl_owner,
    output logic [         ACL_MASKS-1:0][ACL_KEY_W-1:0] acl_upd_masks,
    output logic [      ACL_MEMORIES-1:0]                layout_memory_owner_write,
    output acl_owner_t                                   layout_memory_owner,
    output logic [         ACL_KEY_W-1:0]                layout_memory_owner_mask,
    output logic [         ACL_KEY_W-1:0]                layout_stash_mask_value
);

  // memory clear after reset
  logic                                   init_done;
  logic                                   init_done_next;
  logic                                   clear_step;
  logic [ACL_BUCKET_W-1:0]                clear_bucket;

  // layout
  logic [   ACL_MASKS-1:0][ACL_KEY_W-1:0] mask_q;
  logic [ACL_MEMORIES-1:0]                owner_write_q;
  acl_owner_t                             owner_q;
  logic [   ACL_KEY_W-1:0]                owner_mask_q;

  // lookup pipeline, stage s0 is the key stage
  logic                                   lookup_start_s0;
  logic                                   lookup_valid_s1;
  logic                                   lookup_parity_s1;
  logic [   ACL_KEY_W-1:0]                lookup_key_s1;
  logic                                   lookup_valid_s2;
  logic                                   lookup_parity_s2;
  logic                                   lookup_committed_s2;
  logic                                   lookup_valid_s3;
  logic                                   lookup_committed_s3;
  logic [   ACL_KEY_W-1:0]                lookup_key_s3;
  logic                                   lookup_committed_s4;

  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   lookup_valid_s4;
  /* verilator lint_on UNUSEDSIGNAL */

  // clear every bucket of every memory, one per cycle, then open the table
  assign clear_step = !init_done && (&memory_init_ready);
  assign init_done_next = init_done ||
      (clear_step && clear_bucket == ACL_BUCKET_W'(ACL_BUCKETS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_bucket <= '0;
      init_done    <= 1'b0;
    end else if (clear_step) begin
      clear_bucket <= clear_bucket + 1'b1;
      init_done    <= init_done_next;
    end
  end

  assign acl_init_done         = init_done;
  assign init_memory_clear     = !init_done;
  assign init_memory_bucket    = clear_bucket;
  assign init_memory_done_next = init_done_next;

  // masks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (upd_acl_mask_write) begin
      mask_q[upd_acl_mask_index] <= upd_acl_mask_value;
    end
  end

  assign acl_upd_masks           = mask_q;
  assign layout_stash_mask_value = mask_q[upd_acl_stash_mask];

  // Owner writes reach the memories one cycle after the update unit issues
  // them, from registers here, because the decode and the mask select behind
  // them left too little of the cycle for the memories' 320-bit mask load.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_write_q <= '0;
    end else begin
      for (int j = 0; j < ACL_MEMORIES; j++) begin
        owner_write_q[j] <= upd_acl_owner_write && upd_acl_owner_memory == ACL_MEMORY_INDEX_W'(j);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_acl_owner_write) begin
      owner_q      <= upd_acl_owner;
      owner_mask_q <= mask_q[upd_acl_owner.mask];
    end
  end

  assign layout_memory_owner_write = owner_write_q;
  assign layout_memory_owner       = owner_q;
  assign layout_memory_owner_mask  = owner_mask_q;

  // key stage
  assign lookup_start_s0 = seq_acl_lookup_valid && init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
      lookup_valid_s2 <= 1'b0;
      lookup_valid_s3 <= 1'b0;
      lookup_valid_s4 <= 1'b0;
    end else begin
      lookup_valid_s1 <= lookup_start_s0;
      lookup_valid_s2 <= lookup_valid_s1;
      lookup_valid_s3 <= lookup_valid_s2;
      lookup_valid_s4 <= lookup_valid_s3;
    end
  end

  // Lookups are at least two cycles apart, so each key register serves two
  // stages: lookup_key_s1 in s1 and s2, lookup_key_s3 in s3 and s4.
  always_ff @(posedge clk) begin
    if (lookup_start_s0) begin
      lookup_parity_s1 <= seq_acl_gen_parity;
      lookup_key_s1    <= kb_acl_key;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      lookup_parity_s2 <= lookup_parity_s1;
    end
  end

  // read issue: the stash and the flag owner parity are sampled here
  assign lookup_committed_s2 = lookup_parity_s2 == bundle_acl_flag_parity;

  always_ff @(posedge clk) begin
    if (lookup_valid_s2) begin
      lookup_committed_s3 <= lookup_committed_s2;
      lookup_key_s3       <= lookup_key_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s3) begin
      lookup_committed_s4 <= lookup_committed_s3;
    end
  end

  assign lookup_memory_valid_s1     = lookup_valid_s1;
  assign lookup_engine_valid_s2     = lookup_valid_s2;
  assign lookup_memory_committed_s4 = lookup_committed_s4;
  assign lookup_memory_key_s3       = lookup_key_s3;
  assign lookup_stash_key_s2        = lookup_key_s1;
  assign lookup_stash_committed_s2  = lookup_committed_s2;

endmodule
