module dmt_em_checker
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

    input logic    em_seq_hit,
    input action_t em_seq_action,

    input logic          [EM_BANKS-1:0]              upd_em_req_valid,
    input logic          [EM_BANKS-1:0]              em_upd_req_ready,
    input em_maint_req_t [EM_BANKS-1:0]              upd_em_req,
    input logic          [EM_BANKS-1:0]              em_upd_rsp_valid,
    input em_entry_t     [EM_BANKS-1:0][EM_WAYS-1:0] em_upd_rsp_entries,

    input em_stash_write_t                upd_em_stash_write,
    input em_entry_t       [EM_STASH-1:0] em_upd_stash,

    input logic em_init_done,

    input logic                                                  lookup_valid_s1,
    input logic                                                  lookup_valid_s3,
    input logic    [EM_STASH-1:0]                                stash_match_s1,
    input logic    [EM_BANKS-1:0]                                bank_ram_request,
    input logic    [EM_BANKS-1:0]                                bank_ram_write,
    input logic    [EM_BANKS-1:0][                  EM_WAYS-1:0] way_match_s3,
    input logic    [EM_BANKS-1:0][EM_WAYS*em_entry_w(KEY_W)-1:0] bank_read_data,
    input logic    [EM_BANKS-1:0]                                bank_hit_s4,
    input action_t [EM_BANKS-1:0]                                bank_action_s4,
    input logic                                                  stash_hit_s4,
    input action_t                                               stash_action_s4
);

  localparam int unsigned ENTRY_W = em_entry_w(KEY_W);
  localparam int unsigned MATCH_SLOTS = EM_STASH;
  localparam logic [EM_KEY_W_MAX-1:0] KEY_MASK = {EM_KEY_W_MAX{1'b1}} >> (EM_KEY_W_MAX - KEY_W);
  localparam logic [EM_BUCKET_W_MAX-1:0] BUCKET_MASK =
      {EM_BUCKET_W_MAX{1'b1}} >> (EM_BUCKET_W_MAX - BUCKET_W);

  typedef struct packed {
    entry_flags_t           flags;
    logic [LOG_INDEX_W-1:0] log_index;
    action_t                action;
    logic [KEY_W-1:0]       key;
  } stored_entry_t;

  function automatic logic flags_legal(entry_flags_t flags);
    return (flags == FLAGS_EMPTY) || (flags == FLAGS_ACTIVE) || (flags == FLAGS_PENDING_ADD) ||
        (flags == FLAGS_PENDING_DELETE);
  endfunction

  function automatic logic key_fits(logic [EM_KEY_W_MAX-1:0] entry_key);
    return (entry_key & ~KEY_MASK) == '0;
  endfunction

  // every matching slot holds the same word as the lowest matching one
  function automatic logic copies_identical(logic [MATCH_SLOTS-1:0] match,
                                            em_entry_t [MATCH_SLOTS-1:0] entries);
    logic      found;
    em_entry_t first;
    found = 1'b0;
    first = '0;
    for (int i = 0; i < MATCH_SLOTS; i++) begin
      if (match[i]) begin
        if (found && (entries[i] != first)) begin
          return 1'b0;
        end
        found = 1'b1;
        first = entries[i];
      end
    end
    return 1'b1;
  endfunction

  logic      [   EM_BANKS-1:0] maint_read_accept;
  logic      [   EM_BANKS-1:0] maint_accept;
  logic      [MATCH_SLOTS-1:0] way_match_slots;
  em_entry_t [MATCH_SLOTS-1:0] way_entry_slots;
  logic      [   EM_BANKS-1:0] response_flags_legal;
  logic      [   EM_BANKS-1:0] response_keys_fit;
  logic                        stash_flags_legal;
  logic                        stash_keys_fit;

  for (genvar bank = 0; bank < EM_BANKS; bank++) begin : g_accept
    assign maint_accept[bank] = upd_em_req_valid[bank] && em_upd_req_ready[bank];
    assign maint_read_accept[bank] = maint_accept[bank] && !upd_em_req[bank].write;
  end

  always_comb begin
    way_match_slots = '0;
    way_entry_slots = '0;
    for (int bank = 0; bank < EM_BANKS; bank++) begin
      for (int way = 0; way < EM_WAYS; way++) begin
        stored_entry_t stored;
        stored = bank_read_data[bank][way*ENTRY_W+:ENTRY_W];
        way_match_slots[bank*EM_WAYS+way] = way_match_s3[bank][way];
        way_entry_slots[bank*EM_WAYS+way].flags = stored.flags;
        way_entry_slots[bank*EM_WAYS+way].log_index = stored.log_index;
        way_entry_slots[bank*EM_WAYS+way].action = stored.action;
        way_entry_slots[bank*EM_WAYS+way].key[KEY_W-1:0] = stored.key;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < EM_BANKS; bank++) begin
      response_flags_legal[bank] = 1'b1;
      response_keys_fit[bank] = 1'b1;
      for (int way = 0; way < EM_WAYS; way++) begin
        response_flags_legal[bank] &= flags_legal(em_upd_rsp_entries[bank][way].flags);
        response_keys_fit[bank] &= key_fits(em_upd_rsp_entries[bank][way].key);
      end
    end
  end

  always_comb begin
    stash_flags_legal = 1'b1;
    stash_keys_fit = 1'b1;
    for (int i = 0; i < EM_STASH; i++) begin
      stash_flags_legal &= flags_legal(em_upd_stash[i].flags);
      stash_keys_fit &= key_fits(em_upd_stash[i].key);
    end
  end

  // reset
  a_outputs_low_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !em_seq_hit && (em_upd_req_ready == '0) && (em_upd_rsp_valid == '0) && !em_init_done);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {em_seq_hit, em_upd_req_ready, em_upd_rsp_valid, em_init_done}
  ));

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {seq_em_lookup_valid, bundle_em_flag_parity, upd_em_req_valid, upd_em_stash_write.write}
  ));

  a_lookup_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_em_lookup_valid |-> !$isunknown(
      {seq_em_gen_parity, kb_em_key}
  ));

  a_action_known :
  assert property (@(posedge clk) disable iff (!rst_n) em_seq_hit |-> !$isunknown(em_seq_action));

  // initialization
  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) em_init_done |=> em_init_done);

  a_miss_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !em_init_done |-> !em_seq_hit);

  // lookup
  a_lookup_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_em_lookup_valid |=> !seq_em_lookup_valid);

  a_hit_latency :
  assert property (@(posedge clk) disable iff (!rst_n) em_seq_hit |-> $past(
      seq_em_lookup_valid && em_init_done, EM_LOOKUP_CYCLES
  ));

  a_way_copies_identical :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_s3 |-> copies_identical(
      way_match_slots, way_entry_slots
  ));

  a_stash_copies_identical :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_s1 |-> copies_identical(
      stash_match_s1, em_upd_stash
  ));

  a_bank_copies_same_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_hit_s4[0] && bank_hit_s4[1] |-> bank_action_s4[0] == bank_action_s4[1]);

  // stash
  a_stash_flags_legal :
  assert property (@(posedge clk) disable iff (!rst_n) stash_flags_legal);

  a_stash_write_flags_legal :
  assert property (@(posedge clk) disable iff (!rst_n) upd_em_stash_write.write |-> flags_legal(
      upd_em_stash_write.entry.flags
  ));

  a_stash_keys_fit :
  assert property (@(posedge clk) disable iff (!rst_n) stash_keys_fit);

  for (genvar bank = 0; bank < EM_BANKS; bank++) begin : g_bank
    a_stash_copy_same_action :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_hit_s4[bank] && stash_hit_s4 |-> bank_action_s4[bank] == stash_action_s4);

    // arbitration
    a_no_grant_in_lookup_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid_s1 |-> !em_upd_req_ready[bank]);

    a_no_grant_after_lookup_key :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_em_lookup_valid && em_init_done |=> !em_upd_req_ready[bank]);

    a_not_ready_before_init :
    assert property (@(posedge clk) disable iff (!rst_n) !em_init_done |-> !em_upd_req_ready[bank]);

    // the registered ready must match the slot the lookup leaves free
    a_ready_in_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        em_upd_req_ready[bank] == (em_init_done && !lookup_valid_s1));

    a_read_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_ram_request[bank] && !bank_ram_write[bank] |->
        lookup_valid_s1 || maint_read_accept[bank]);

    a_write_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_ram_request[bank] && bank_ram_write[bank] |->
        !em_init_done || (maint_accept[bank] && upd_em_req[bank].write));

    a_bucket_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        upd_em_req_valid[bank] |-> (upd_em_req[bank].bucket & ~BUCKET_MASK) == '0);

    // maintenance response
    a_response_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        maint_read_accept[bank] |-> ##MAINT_READ_CYCLES em_upd_rsp_valid[bank]);

    a_response_requested :
    assert property (@(posedge clk) disable iff (!rst_n) em_upd_rsp_valid[bank] |-> $past(
        maint_read_accept[bank], MAINT_READ_CYCLES
    ));

    a_response_flags_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        em_upd_rsp_valid[bank] |-> response_flags_legal[bank]);

    a_response_keys_fit :
    assert property (@(posedge clk) disable iff (!rst_n)
        em_upd_rsp_valid[bank] |-> response_keys_fit[bank]);

    c_bank_hit :
    cover property (@(posedge clk) disable iff (!rst_n) bank_hit_s4[bank]);
  end

  c_stash_hit :
  cover property (@(posedge clk) disable iff (!rst_n) stash_hit_s4);

  c_copies_in_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n) bank_hit_s4[0] && bank_hit_s4[1]);

  for (genvar i = 0; i < EM_STASH; i++) begin : g_stash
    c_stash_write :
    cover property (@(posedge clk) disable iff (!rst_n)
        upd_em_stash_write.write && (upd_em_stash_write.index == EM_STASH_INDEX_W'(i)));
  end

  c_stash_write_in_lookup_read :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_valid_s1 && upd_em_stash_write.write);

endmodule

bind dmt_em_engine dmt_em_checker #(
    .KEY_W   (KEY_W),
    .BUCKET_W(BUCKET_W)
) u_dmt_em_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_em_lookup_valid  (seq_em_lookup_valid),
    .seq_em_gen_parity    (seq_em_gen_parity),
    .kb_em_key            (kb_em_key),
    .bundle_em_flag_parity(bundle_em_flag_parity),
    .em_seq_hit           (em_seq_hit),
    .em_seq_action        (em_seq_action),
    .upd_em_req_valid     (upd_em_req_valid),
    .em_upd_req_ready     (em_upd_req_ready),
    .upd_em_req           (upd_em_req),
    .em_upd_rsp_valid     (em_upd_rsp_valid),
    .em_upd_rsp_entries   (em_upd_rsp_entries),
    .upd_em_stash_write   (upd_em_stash_write),
    .em_upd_stash         (em_upd_stash),
    .em_init_done         (em_init_done),
    .lookup_valid_s1      (lookup_valid_s1),
    .lookup_valid_s3      (lookup_valid_s3),
    .stash_match_s1       (stash_match_s1),
    .bank_ram_request     (bank_ram_request),
    .bank_ram_write       (bank_ram_write),
    .way_match_s3         (way_match_s3),
    .bank_read_data       (bank_read_data),
    .bank_hit_s4          (bank_hit_s4),
    .bank_action_s4       (bank_action_s4),
    .stash_hit_s4         (stash_hit_s4),
    .stash_action_s4      (stash_action_s4)
);
