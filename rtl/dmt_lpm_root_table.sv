module dmt_lpm_root_table
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
#(
    localparam int unsigned KEY_W = KEY_BYTES[3] * 8,
    localparam int unsigned CLEAR_W = LPM_NODE_ADDRESS_W
) (
    input logic clk,
    input logic rst_n,

    // lookup
    input  logic                  seq_lpm_lookup_valid,
    input  logic                  seq_lpm_gen_parity,
    input  logic      [KEY_W-1:0] kb_lpm_key,
    input  logic                  bundle_lpm_flag_parity,
    output lpm_walk_t             root_level_walk_s2,
    output logic                  root_level_read_next,

    // memory clear
    output logic               root_engine_init_done,
    output logic               root_level_clear,
    output logic               root_level_clear_next,
    output logic [CLEAR_W-1:0] root_level_clear_address,

    // roots
    input  lpm_root_index_t   upd_lpm_root_index,
    output lpm_root_t         lpm_upd_root,
    input  logic              upd_lpm_root_write,
    input  lpm_root_pointer_t upd_lpm_root_pending,
    input  logic              upd_lpm_root_flip,
    input  logic              upd_lpm_root_discard
);

  localparam int unsigned VRF_W = 8;
  localparam int unsigned FAMILY_BIT = 8;
  localparam int unsigned POINTER_W = $bits(lpm_root_pointer_t);
  localparam int unsigned ROOT_LANES = 2;

  // memory clear
  logic                                  init_done;
  logic              [      CLEAR_W-1:0] clear_address;

  // key and root stages
  logic                                  lookup_valid_s1;
  logic                                  lookup_parity_s1;
  lpm_root_index_t                       root_index_s0;
  lpm_root_index_t                       root_index_s1;
  logic              [LPM_ADDRESS_W-1:0] address_s1;
  logic                                  use_pending_s1;
  logic                                  lane_s1;
  logic                                  root_open_s1;
  logic                                  walk_valid_s2;
  logic                                  lane_s2;
  logic                                  root_open_s2;
  lpm_root_pointer_t                     pointer_s2;
  logic              [LPM_ADDRESS_W-1:0] address_s2;
  logic                                  ipv6_s2;
  lpm_walk_t                             walk_s2;

  // roots: both pointers in the RAM, one lane each, the dirty bit and the
  // lane of the active pointer in flops
  logic              [    LPM_ROOTS-1:0] root_dirty_q;
  logic              [    LPM_ROOTS-1:0] root_lane_q;
  logic                                  root_ram_request;
  logic                                  root_ram_write;
  lpm_root_index_t                       root_ram_address;
  logic              [   ROOT_LANES-1:0] root_ram_lane_enable;
  lpm_root_pointer_t [   ROOT_LANES-1:0] root_ram_write_data;
  lpm_root_pointer_t [   ROOT_LANES-1:0] root_read_data;
  logic                                  root_maint_valid;
  logic                                  root_maint_ready;
  logic                                  root_maint_write;
  lpm_root_index_t                       root_maint_address;
  logic              [   ROOT_LANES-1:0] root_maint_lane_enable;
  lpm_root_pointer_t                     root_maint_pointer;
  logic                                  root_rsp_valid;

  // root writes, held one cycle when the lookup owns the port
  logic                                  root_write_held_q;
  lpm_root_index_t                       root_write_index_q;
  lpm_root_pointer_t                     root_write_pointer_q;
  logic                                  root_write_land;
  lpm_root_index_t                       root_write_index;

  // root reads of the update unit
  logic                                  root_read_issue;
  logic                                  root_read_busy_q;
  logic                                  root_read_spoiled_q;
  lpm_root_index_t                       root_read_index_q;
  logic                                  root_word_current_q;
  lpm_root_index_t                       root_word_index_q;
  lpm_root_pointer_t [   ROOT_LANES-1:0] root_word_q;

  // clear every node row, then open the table; results are not cleared
  // because a lookup reads only a result that a written node points to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_address <= '0;
      init_done     <= 1'b0;
    end else if (!init_done) begin
      clear_address <= clear_address + 1'b1;
      init_done     <= clear_address == CLEAR_W'(LPM_LEVEL_NODES - 1);
    end
  end

  assign root_engine_init_done    = init_done;
  assign root_level_clear         = !init_done;
  assign root_level_clear_next    = !init_done && clear_address != CLEAR_W'(LPM_LEVEL_NODES - 1);
  assign root_level_clear_address = clear_address;

  // key stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
    end else begin
      lookup_valid_s1 <= seq_lpm_lookup_valid;
    end
  end

  assign root_index_s0 = {kb_lpm_key[VRF_W-1:0], kb_lpm_key[FAMILY_BIT]};

  always_ff @(posedge clk) begin
    if (seq_lpm_lookup_valid) begin
      lookup_parity_s1 <= seq_lpm_gen_parity;
      root_index_s1    <= root_index_s0;
      root_open_s1     <= init_done;
      address_s1       <= kb_lpm_key[KEY_W-1-:LPM_ADDRESS_W];
    end
  end

  // root lane: the flag owner parity is sampled here, with the RAM read in flight
  assign use_pending_s1 = root_dirty_q[root_index_s1] &&
      (lookup_parity_s1 == bundle_lpm_flag_parity);
  assign lane_s1 = root_lane_q[root_index_s1] ^ use_pending_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s2 <= 1'b0;
    end else begin
      walk_valid_s2 <= lookup_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      lane_s2      <= lane_s1;
      root_open_s2 <= root_open_s1;
      address_s2   <= address_s1;
      ipv6_s2      <= root_index_s1[0];
    end
  end

  // a lookup during the clear reads no root and misses
  assign pointer_s2 = root_open_s2 ? root_read_data[lane_s2] : '0;

  always_comb begin
    walk_s2           = '0;
    walk_s2.valid     = walk_valid_s2;
    walk_s2.read      = pointer_s2.valid;
    walk_s2.node_base = LPM_NODE_ADDRESS_W'(pointer_s2.node);
    walk_s2.address   = address_s2;
    walk_s2.ipv6      = ipv6_s2;
  end

  assign root_level_walk_s2 = walk_s2;

  // level 0 sets its maintenance ready from this, one cycle before its read issue
  assign root_level_read_next = lookup_valid_s1 && root_open_s1;

  // Root port. The lookup reads in its key stage and owns that cycle. The
  // clear writes zero pointers in both lanes of every root before the table
  // opens, then root writes go ahead of the reads of the update unit.
  assign root_read_issue = init_done && !upd_lpm_root_write && !root_write_held_q &&
      !root_read_busy_q && !(root_word_current_q && root_word_index_q == upd_lpm_root_index);

  always_comb begin
    root_maint_valid       = 1'b0;
    root_maint_write       = 1'b0;
    root_maint_address     = upd_lpm_root_index;
    root_maint_lane_enable = '1;
    root_maint_pointer     = upd_lpm_root_pending;
    if (!init_done) begin
      root_maint_valid   = 1'b1;
      root_maint_write   = 1'b1;
      root_maint_address = clear_address[LPM_ROOT_INDEX_W-1:0];
      root_maint_pointer = '0;
    end else if (root_write_held_q) begin
      root_maint_valid       = 1'b1;
      root_maint_write       = 1'b1;
      root_maint_address     = root_write_index_q;
      root_maint_lane_enable = ROOT_LANES'(1) << !root_lane_q[root_write_index_q];
      root_maint_pointer     = root_write_pointer_q;
    end else if (upd_lpm_root_write) begin
      root_maint_valid       = 1'b1;
      root_maint_write       = 1'b1;
      root_maint_lane_enable = ROOT_LANES'(1) << !root_lane_q[upd_lpm_root_index];
    end else begin
      root_maint_valid = root_read_issue;
    end
  end

  dmt_slot_arbiter #(
      .ADDRESS_W  (LPM_ROOT_INDEX_W),
      .LANES      (ROOT_LANES),
      .LANE_W     (POINTER_W),
      .READ_CYCLES(MAINT_READ_CYCLES)
  ) u_root_arbiter (
      .clk                  (clk),
      .rst_n                (rst_n),
      .init_arb_clear       (!init_done),
      .lookup_arb_read      (seq_lpm_lookup_valid),
      .lookup_arb_address   (root_index_s0),
      .maint_arb_valid      (root_maint_valid),
      .arb_maint_ready      (root_maint_ready),
      .maint_arb_write      (root_maint_write),
      .maint_arb_address    (root_maint_address),
      .maint_arb_lane_enable(root_maint_lane_enable),
      .maint_arb_write_data ({ROOT_LANES{root_maint_pointer}}),
      .arb_maint_rsp_valid  (root_rsp_valid),
      .arb_ram_request      (root_ram_request),
      .arb_ram_write        (root_ram_write),
      .arb_ram_address      (root_ram_address),
      .arb_ram_lane_enable  (root_ram_lane_enable),
      .arb_ram_write_data   (root_ram_write_data)
  );

  dmt_ram_sp #(
      .DEPTH (LPM_ROOTS),
      .LANE_W(POINTER_W),
      .LANES (ROOT_LANES)
  ) u_root_ram (
      .clk            (clk),
      .ram_request    (root_ram_request),
      .ram_write      (root_ram_write),
      .ram_address    (root_ram_address),
      .ram_lane_enable(root_ram_lane_enable),
      .ram_write_data (root_ram_write_data),
      .ram_read_data  (root_read_data)
  );

  // a write that meets a lookup lands in the next cycle, which no lookup can take
  assign root_write_land = init_done && root_maint_ready &&
      (root_write_held_q || upd_lpm_root_write);
  assign root_write_index = root_write_held_q ? root_write_index_q : upd_lpm_root_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_write_held_q <= 1'b0;
    end else if (root_write_held_q) begin
      root_write_held_q <= !root_write_land;
    end else begin
      root_write_held_q <= upd_lpm_root_write && !root_write_land;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_lpm_root_write && !root_write_held_q) begin
      root_write_index_q   <= upd_lpm_root_index;
      root_write_pointer_q <= upd_lpm_root_pending;
    end
  end

  // Root state. A write sets the dirty bit of its root with the RAM write of
  // the pending lane. A flip swaps the lanes of every dirty root and a discard
  // drops every dirty bit, each in one cycle. A held write that lands with a
  // flip or a discard came first, so its root is flipped or dropped as well.
  for (genvar root = 0; root < LPM_ROOTS; root++) begin : g_root
    logic root_write;

    assign root_write = root_write_land && root_write_index == lpm_root_index_t'(root);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        root_dirty_q[root] <= 1'b0;
        root_lane_q[root]  <= 1'b0;
      end else if (upd_lpm_root_flip && (root_dirty_q[root] || root_write)) begin
        root_lane_q[root]  <= !root_lane_q[root];
        root_dirty_q[root] <= 1'b0;
      end else if (upd_lpm_root_discard) begin
        root_dirty_q[root] <= 1'b0;
      end else if (root_write) begin
        root_dirty_q[root] <= 1'b1;
      end
    end
  end

  // Root reads of the update unit. The RAM word of the root it names is kept
  // with the index it came from, and stays current until a root write is
  // given. The dirty bit and the active lane are taken live, because a flip
  // or a discard leaves the word unchanged.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_read_busy_q    <= 1'b0;
      root_read_spoiled_q <= 1'b0;
      root_read_index_q   <= '0;
      root_word_current_q <= 1'b0;
      root_word_index_q   <= '0;
    end else begin
      if (root_read_issue && root_maint_ready) begin
        root_read_busy_q    <= 1'b1;
        root_read_spoiled_q <= 1'b0;
        root_read_index_q   <= upd_lpm_root_index;
      end else if (root_rsp_valid) begin
        root_read_busy_q <= 1'b0;
      end else if (upd_lpm_root_write || root_write_held_q) begin
        root_read_spoiled_q <= 1'b1;
      end

      if (upd_lpm_root_write || root_write_held_q) begin
        root_word_current_q <= 1'b0;
      end else if (root_rsp_valid) begin
        root_word_current_q <= !root_read_spoiled_q;
      end

      if (root_rsp_valid) begin
        root_word_index_q <= root_read_index_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (root_rsp_valid) begin
      root_word_q <= root_read_data;
    end
  end

  always_comb begin
    lpm_upd_root.ready   = root_word_current_q && root_word_index_q == upd_lpm_root_index;
    lpm_upd_root.active  = root_word_q[root_lane_q[root_word_index_q]];
    lpm_upd_root.pending = root_word_q[!root_lane_q[root_word_index_q]];
    lpm_upd_root.dirty   = root_dirty_q[root_word_index_q];
  end

endmodule
