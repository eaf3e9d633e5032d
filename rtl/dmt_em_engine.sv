module dmt_em_engine
  import dmt_pkg::*;
#(
    parameter int unsigned KEY_W = 64,
    parameter int unsigned BUCKET_W = 9
) (
    input logic clk,
    input logic rst_n,

    input logic             seq_em_lookup_valid,
    input logic             seq_em_gen_parity,
    input logic [KEY_W-1:0] kb_em_key,
    input logic             bundle_em_flag_parity,

    output logic    em_seq_hit,
    output action_t em_seq_action,

    input  logic          [EM_BANKS-1:0]              upd_em_req_valid,
    output logic          [EM_BANKS-1:0]              em_upd_req_ready,
    input  em_maint_req_t [EM_BANKS-1:0]              upd_em_req,
    output logic          [EM_BANKS-1:0]              em_upd_rsp_valid,
    output em_entry_t     [EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries,

    input  em_stash_write_t                upd_em_stash_write,
    output em_entry_t       [EM_STASH-1:0] em_upd_stash,

    output logic em_init_done
);

  localparam int unsigned ENTRY_W = em_entry_w(KEY_W);
  localparam int unsigned BUCKETS = 2 ** BUCKET_W;
  localparam int unsigned BANK_W = EM_WAYS * ENTRY_W;
  // the key is compared in parts of the width of a deep memory column, so
  // that each part's compare stays beside the memory that holds its bits
  localparam int unsigned KEY_PART_W = 39;
  localparam int unsigned KEY_PARTS = (KEY_W + KEY_PART_W - 1) / KEY_PART_W;

  typedef struct packed {
    entry_flags_t           flags;
    logic [LOG_INDEX_W-1:0] log_index;
    action_t                action;
    logic [KEY_W-1:0]       key;
  } stored_entry_t;

  function automatic stored_entry_t narrow_entry(em_entry_t entry);
    stored_entry_t stored;
    stored.flags     = entry.flags;
    stored.log_index = entry.log_index;
    stored.action    = entry.action;
    stored.key       = entry.key[KEY_W-1:0];
    return stored;
  endfunction

  function automatic em_entry_t widen_entry(stored_entry_t stored);
    em_entry_t entry;
    entry                = '0;
    entry.flags          = stored.flags;
    entry.log_index      = stored.log_index;
    entry.action         = stored.action;
    entry.key[KEY_W-1:0] = stored.key;
    return entry;
  endfunction

  // memory clear after reset
  logic                                       init_done;
  logic                                       init_done_next;
  logic                                       clear_step;
  logic          [BUCKET_W-1:0]               clear_bucket;

  // lookup pipeline, stage s0 is the key stage
  logic                                       lookup_start_s0;
  logic          [BUCKET_W-1:0]               bank_bucket_s0       [EM_BANKS];
  logic                                       lookup_valid_s1;
  logic                                       lookup_parity_s1;
  logic                                       lookup_committed_s1;
  logic          [   KEY_W-1:0]               lookup_key_s1;
  logic          [BUCKET_W-1:0]               bank_bucket_s1       [EM_BANKS];
  logic                                       lookup_valid_s2;
  logic                                       lookup_committed_s2;
  logic          [   KEY_W-1:0]               lookup_key_s2;
  logic                                       lookup_valid_s3;
  logic                                       lookup_committed_s3;

  // stash
  stored_entry_t                              stash_write_entry;
  stored_entry_t [EM_STASH-1:0]               stash_entry;
  logic          [EM_STASH-1:0]               stash_match_s1;
  action_t                                    stash_action_s1;
  logic                                       stash_hit_s1;
  logic                                       stash_hit_s2;
  action_t                                    stash_action_s2;
  logic                                       stash_hit_s3;
  action_t                                    stash_action_s3;
  logic                                       stash_hit_s4;
  action_t                                    stash_action_s4;

  // banks
  logic          [EM_BANKS-1:0]               arb_maint_ready;
  logic                                       maint_ready_q;
  logic          [EM_BANKS-1:0]               maint_arb_valid;
  logic          [EM_BANKS-1:0]               maint_arb_write;
  logic          [EM_BANKS-1:0][BUCKET_W-1:0] maint_arb_bucket;
  logic          [EM_BANKS-1:0][ EM_WAYS-1:0] maint_arb_way_enable;
  logic          [EM_BANKS-1:0][  BANK_W-1:0] maint_arb_write_data;
  logic          [EM_BANKS-1:0]               bank_ram_request;
  logic          [EM_BANKS-1:0]               bank_ram_write;
  logic          [EM_BANKS-1:0][BUCKET_W-1:0] bank_ram_bucket;
  logic          [EM_BANKS-1:0][ EM_WAYS-1:0] bank_ram_way_enable;
  logic          [EM_BANKS-1:0][  BANK_W-1:0] bank_ram_write_data;
  logic          [EM_BANKS-1:0][  BANK_W-1:0] bank_read_next;
  logic          [EM_BANKS-1:0]               bank_read_pending;
  logic          [EM_BANKS-1:0][  BANK_W-1:0] bank_read_data;
  logic          [EM_BANKS-1:0][ EM_WAYS-1:0][KEY_PARTS-1:0] key_part_equal_s2;
  logic          [EM_BANKS-1:0][ EM_WAYS-1:0][KEY_PARTS-1:0] key_part_equal_s3;
  logic          [EM_BANKS-1:0][ EM_WAYS-1:0] way_key_equal_s3;
  logic          [EM_BANKS-1:0][ EM_WAYS-1:0] way_match_s3;
  logic          [EM_BANKS-1:0]               bank_hit_s3;
  action_t       [EM_BANKS-1:0]               bank_action_s3;
  logic          [EM_BANKS-1:0]               bank_hit_s4;
  action_t       [EM_BANKS-1:0]               bank_action_s4;

  // final select
  logic                                       lookup_hit_s4;
  action_t                                    lookup_action_s4;

  // clear every bucket of both banks, one per cycle, then open the table
  assign clear_step = !init_done && (&arb_maint_ready);
  assign init_done_next = init_done || (clear_step && clear_bucket == BUCKET_W'(BUCKETS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_bucket <= '0;
      init_done    <= 1'b0;
    end else if (clear_step) begin
      clear_bucket <= clear_bucket + 1'b1;
      init_done    <= init_done_next;
    end
  end

  assign em_init_done = init_done;

  // key stage: both hashes
  assign lookup_start_s0 = seq_em_lookup_valid && init_done;

  // A lookup at the key stage reads both banks in the next cycle, so the
  // ready of both ports leaves the engine from one register. It equals the
  // arbiter's ready after the clear.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_ready_q <= 1'b0;
    end else begin
      maint_ready_q <= init_done_next && !lookup_start_s0;
    end
  end

  for (genvar bank = 0; bank < EM_BANKS; bank++) begin : g_hash
    dmt_hash #(
        .KEY_W   (KEY_W),
        .INDEX_W (BUCKET_W),
        .FUNCTION(bank)
    ) u_hash (
        .hash_key  (kb_em_key),
        .hash_index(bank_bucket_s0[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
    end else begin
      lookup_valid_s1 <= lookup_start_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_start_s0) begin
      lookup_parity_s1 <= seq_em_gen_parity;
      lookup_key_s1    <= kb_em_key;
      bank_bucket_s1   <= bank_bucket_s0;
    end
  end

  // bank read issue: the stash and the flag owner parity are sampled here
  assign lookup_committed_s1 = (lookup_parity_s1 == bundle_em_flag_parity);

  assign stash_write_entry   = narrow_entry(upd_em_stash_write.entry);

  dmt_em_stash #(
      .KEY_W(KEY_W)
  ) u_stash (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .engine_stash_write       (upd_em_stash_write.write),
      .engine_stash_index       (upd_em_stash_write.index),
      .engine_stash_entry       (stash_write_entry),
      .stash_engine_entries     (stash_entry),
      .lookup_stash_key_s1      (lookup_key_s1),
      .lookup_stash_committed_s1(lookup_committed_s1),
      .stash_lookup_match_s1    (stash_match_s1),
      .stash_lookup_action_s1   (stash_action_s1)
  );

  assign stash_hit_s1 = lookup_valid_s1 && (stash_match_s1 != '0);

  for (genvar i = 0; i < EM_STASH; i++) begin : g_stash_export
    assign em_upd_stash[i] = widen_entry(stash_entry[i]);
  end

  // carry the lookup to the compare stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s2 <= 1'b0;
      lookup_valid_s3 <= 1'b0;
      stash_hit_s2    <= 1'b0;
      stash_hit_s3    <= 1'b0;
      stash_hit_s4    <= 1'b0;
    end else begin
      lookup_valid_s2 <= lookup_valid_s1;
      lookup_valid_s3 <= lookup_valid_s2;
      stash_hit_s2    <= stash_hit_s1;
      stash_hit_s3    <= stash_hit_s2;
      stash_hit_s4    <= stash_hit_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      lookup_committed_s2 <= lookup_committed_s1;
      lookup_key_s2       <= lookup_key_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s2) begin
      lookup_committed_s3 <= lookup_committed_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_hit_s1) begin
      stash_action_s2 <= stash_action_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_hit_s2) begin
      stash_action_s3 <= stash_action_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (stash_hit_s3) begin
      stash_action_s4 <= stash_action_s3;
    end
  end

  // banks: arbiter, memory and way compare
  for (genvar bank = 0; bank < EM_BANKS; bank++) begin : g_bank
    // the clear owns the maintenance side until the table opens
    always_comb begin
      if (init_done) begin
        maint_arb_valid[bank]      = upd_em_req_valid[bank];
        maint_arb_write[bank]      = upd_em_req[bank].write;
        maint_arb_bucket[bank]     = upd_em_req[bank].bucket[BUCKET_W-1:0];
        maint_arb_way_enable[bank] = upd_em_req[bank].way_enable;
        maint_arb_write_data[bank] = {EM_WAYS{narrow_entry(upd_em_req[bank].entry)}};
      end else begin
        maint_arb_valid[bank]      = 1'b1;
        maint_arb_write[bank]      = 1'b1;
        maint_arb_bucket[bank]     = clear_bucket;
        maint_arb_way_enable[bank] = '1;
        maint_arb_write_data[bank] = '0;
      end
    end

    assign em_upd_req_ready[bank] = maint_ready_q;

    dmt_slot_arbiter #(
        .ADDRESS_W  (BUCKET_W),
        .LANES      (EM_WAYS),
        .LANE_W     (ENTRY_W),
        .READ_CYCLES(MAINT_READ_CYCLES)
    ) u_arbiter (
        .clk                  (clk),
        .rst_n                (rst_n),
        .init_arb_clear       (!init_done),
        .lookup_arb_read      (lookup_valid_s1),
        .lookup_arb_address   (bank_bucket_s1[bank]),
        .maint_arb_valid      (maint_arb_valid[bank]),
        .arb_maint_ready      (arb_maint_ready[bank]),
        .maint_arb_write      (maint_arb_write[bank]),
        .maint_arb_address    (maint_arb_bucket[bank]),
        .maint_arb_lane_enable(maint_arb_way_enable[bank]),
        .maint_arb_write_data (maint_arb_write_data[bank]),
        .arb_maint_rsp_valid  (em_upd_rsp_valid[bank]),
        .arb_ram_request      (bank_ram_request[bank]),
        .arb_ram_write        (bank_ram_write[bank]),
        .arb_ram_address      (bank_ram_bucket[bank]),
        .arb_ram_lane_enable  (bank_ram_way_enable[bank]),
        .arb_ram_write_data   (bank_ram_write_data[bank])
    );

    dmt_ram_sp #(
        .DEPTH          (BUCKETS),
        .LANE_W         (ENTRY_W),
        .LANES          (EM_WAYS),
        .OUTPUT_REGISTER(1'b0)
    ) u_ram (
        .clk            (clk),
        .ram_request    (bank_ram_request[bank]),
        .ram_write      (bank_ram_write[bank]),
        .ram_address    (bank_ram_bucket[bank]),
        .ram_lane_enable(bank_ram_way_enable[bank]),
        .ram_write_data (bank_ram_write_data[bank]),
        .ram_read_data  (bank_read_next[bank])
    );

    // The key compare takes the read data in s2, as it leaves the memory,
    // and the flag check and way select follow in s3, because across the
    // memories of a wide table one cycle did not hold both.
    always_ff @(posedge clk) begin
      bank_read_pending[bank] <= bank_ram_request[bank] && !bank_ram_write[bank];
    end

    always_ff @(posedge clk) begin
      if (bank_read_pending[bank]) begin
        bank_read_data[bank] <= bank_read_next[bank];
      end
    end

    // the key is the low field of a stored entry
    for (genvar way = 0; way < EM_WAYS; way++) begin : g_key_compare
      for (genvar part = 0; part < KEY_PARTS; part++) begin : g_part
        localparam int unsigned LOW = part * KEY_PART_W;
        localparam int unsigned WIDTH = (KEY_W - LOW < KEY_PART_W) ? KEY_W - LOW : KEY_PART_W;

        assign key_part_equal_s2[bank][way][part] =
            bank_read_next[bank][way*ENTRY_W+LOW+:WIDTH] == lookup_key_s2[LOW+:WIDTH];
      end

      assign way_key_equal_s3[bank][way] = &key_part_equal_s3[bank][way];
    end

    always_ff @(posedge clk) begin
      if (lookup_valid_s2) begin
        key_part_equal_s3[bank] <= key_part_equal_s2[bank];
      end
    end

    for (genvar way = 0; way < EM_WAYS; way++) begin : g_response
      assign em_upd_rsp_entries[bank][way] = widen_entry(
          bank_read_data[bank][way*ENTRY_W+:ENTRY_W]
      );
    end

    // read data of the lookup arrives in s3
    dmt_em_compare #(
        .KEY_W(KEY_W)
    ) u_compare (
        .lookup_compare_key_equal_s3(way_key_equal_s3[bank]),
        .lookup_compare_committed_s3(lookup_committed_s3),
        .ram_compare_ways_s3        (bank_read_data[bank]),
        .compare_way_match_s3       (way_match_s3[bank]),
        .compare_bank_action_s3     (bank_action_s3[bank])
    );

    assign bank_hit_s3[bank] = lookup_valid_s3 && (way_match_s3[bank] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_hit_s4[bank] <= 1'b0;
      end else begin
        bank_hit_s4[bank] <= bank_hit_s3[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_hit_s3[bank]) begin
        bank_action_s4[bank] <= bank_action_s3[bank];
      end
    end
  end

  // select: bank 0, then bank 1, then the stash
  assign lookup_hit_s4 = bank_hit_s4[0] || bank_hit_s4[1] || stash_hit_s4;

  always_comb begin
    if (bank_hit_s4[0]) begin
      lookup_action_s4 = bank_action_s4[0];
    end else if (bank_hit_s4[1]) begin
      lookup_action_s4 = bank_action_s4[1];
    end else begin
      lookup_action_s4 = stash_action_s4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_seq_hit <= 1'b0;
    end else begin
      em_seq_hit <= lookup_hit_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_hit_s4) begin
      em_seq_action <= lookup_action_s4;
    end
  end

endmodule
