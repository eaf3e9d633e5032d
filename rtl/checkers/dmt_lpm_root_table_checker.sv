module dmt_lpm_root_table_checker
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        seq_lpm_lookup_valid,
    input logic        seq_lpm_gen_parity,
    input logic [79:0] kb_lpm_key,
    input logic        bundle_lpm_flag_parity,

    input logic              upd_lpm_root_flip,
    input logic              upd_lpm_root_discard,
    input logic              upd_lpm_root_write,
    input lpm_root_index_t   upd_lpm_root_index,
    input lpm_root_pointer_t upd_lpm_root_pending,
    input lpm_root_t         lpm_upd_root,

    input logic              walk_valid_s2,
    input lpm_root_pointer_t pointer_s2,
    input logic              root_write_held_q,
    input logic              root_write_land
);

  localparam int unsigned FAMILY_BIT = 8;
  localparam int unsigned ROOT_CYCLES = 2;

  default clocking @(posedge clk);
  endclocking

  // assertions sample the asynchronous reset, which the design only uses as a reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // reference roots, written, flipped and discarded as the update unit asks
  typedef struct packed {
    lpm_root_pointer_t active;
    lpm_root_pointer_t pending;
    logic              dirty;
  } reference_root_t;

  reference_root_t [LPM_ROOTS-1:0] root_q;

  always_ff @(posedge clk or negedge rst_n) begin
    for (int root = 0; root < LPM_ROOTS; root++) begin
      if (!rst_n) begin
        root_q[root] <= '0;
      end else begin
        if (upd_lpm_root_write && upd_lpm_root_index == lpm_root_index_t'(root)) begin
          root_q[root].pending <= upd_lpm_root_pending;
          root_q[root].dirty   <= 1'b1;
        end else if (upd_lpm_root_flip && root_q[root].dirty) begin
          root_q[root].active <= root_q[root].pending;
          root_q[root].dirty  <= 1'b0;
        end else if (upd_lpm_root_discard) begin
          root_q[root].dirty <= 1'b0;
        end
      end
    end
  end

  // root select
  lpm_root_index_t   entry_root;
  reference_root_t   entry_root_state;
  lpm_root_pointer_t entry_view;

  assign entry_root = {kb_lpm_key[7:0], kb_lpm_key[FAMILY_BIT]};
  assign entry_root_state = root_q[entry_root];
  assign entry_view = (entry_root_state.dirty && seq_lpm_gen_parity == bundle_lpm_flag_parity) ?
      entry_root_state.pending : entry_root_state.active;

  // No root write, flip, discard or open may change the pointer that a
  // lookup's own generation sees between its key stage and its root read.
  a_root_view_held :
  assert property (seq_lpm_lookup_valid |-> ##ROOT_CYCLES walk_valid_s2 && pointer_s2 == $past(
      entry_view, ROOT_CYCLES
  ));

  // the root port takes a held write in the next cycle because lookups come
  // at most every second cycle
  a_lookup_spacing :
  assert property (seq_lpm_lookup_valid |=> !seq_lpm_lookup_valid);

  a_root_write_held_one_cycle :
  assert property (root_write_held_q |-> root_write_land && !upd_lpm_root_write);

  // the update unit's view of a root it reads, once ready
  reference_root_t   update_root_state;
  lpm_root_pointer_t update_view;
  lpm_root_pointer_t update_expected;

  assign update_root_state = root_q[upd_lpm_root_index];
  assign update_view = lpm_upd_root.dirty ? lpm_upd_root.pending : lpm_upd_root.active;
  assign update_expected = update_root_state.dirty ? update_root_state.pending :
      update_root_state.active;

  a_update_root_view :
  assert property (lpm_upd_root.ready |-> update_view == update_expected &&
                   lpm_upd_root.dirty == update_root_state.dirty);

  c_update_root_ready :
  cover property (lpm_upd_root.ready && update_root_state.dirty);

  c_root_write_held :
  cover property (root_write_held_q);

  c_root_pending_view :
  cover property (seq_lpm_lookup_valid && entry_root_state.dirty &&
                  seq_lpm_gen_parity == bundle_lpm_flag_parity &&
                  entry_root_state.pending != entry_root_state.active);

  c_root_active_view :
  cover property (seq_lpm_lookup_valid && entry_root_state.dirty &&
                  seq_lpm_gen_parity != bundle_lpm_flag_parity &&
                  entry_root_state.pending != entry_root_state.active);

endmodule

bind dmt_lpm_root_table dmt_lpm_root_table_checker u_dmt_lpm_root_table_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .seq_lpm_lookup_valid  (seq_lpm_lookup_valid),
    .seq_lpm_gen_parity    (seq_lpm_gen_parity),
    .kb_lpm_key            (kb_lpm_key),
    .bundle_lpm_flag_parity(bundle_lpm_flag_parity),
    .upd_lpm_root_flip     (upd_lpm_root_flip),
    .upd_lpm_root_discard  (upd_lpm_root_discard),
    .upd_lpm_root_write    (upd_lpm_root_write),
    .upd_lpm_root_index    (upd_lpm_root_index),
    .upd_lpm_root_pending  (upd_lpm_root_pending),
    .lpm_upd_root          (lpm_upd_root),
    .walk_valid_s2         (walk_valid_s2),
    .pointer_s2            (pointer_s2),
    .root_write_held_q     (root_write_held_q),
    .root_write_land       (root_write_land)
);
