module dmt_lpm_root_checker
  import dmt_pkg::*;
  import dmt_lpm_pkg::*;
  import dmt_formal_pkg::*;
#(
    parameter int unsigned ROOTS_USED = 2,
    localparam int unsigned ROOT_W = (ROOTS_USED > 1) ? $clog2(ROOTS_USED) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                           lookup_valid,
    input logic                           lookup_parity,
    input logic              [ROOT_W-1:0] lookup_root,
    input lpm_root_pointer_t              lookup_expect,
    input lpm_walk_t                      walk_s2,

    input phase_e                                         phase,
    input logic                                           gen_parity,
    input logic                                           owner_parity,
    input logic                                           flip,
    input logic                                           discard,
    input lpm_root_pointer_t [1:0][ROOTS_USED-1:0]        shadow,
    input logic                                           root_open,
    input lpm_root_t         [ROOTS_USED-1:0]             root
);

  localparam int unsigned ROOT_CYCLES = 2;

  logic        [1:0] live;
  logic        [1:0] views_ok;
  logic              dirty_any;
  int unsigned       failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // generations a packet can carry: G, and the other one while a bundle is
  // open (the owner F) or draining (the previous G)
  assign live[0] = !gen_parity || phase == PHASE_OPEN || phase == PHASE_DRAIN;
  assign live[1] = gen_parity || phase == PHASE_OPEN || phase == PHASE_DRAIN;

  always_comb begin
    dirty_any = 1'b0;
    for (int parity = 0; parity < 2; parity++) begin
      views_ok[parity] = 1'b1;
      for (int index = 0; index < ROOTS_USED; index++) begin
        lpm_root_pointer_t view;
        view = (root[index].dirty && 1'(parity) == owner_parity) ? root[index].pending :
            root[index].active;
        views_ok[parity] &= view == shadow[parity][index];
      end
    end
    for (int index = 0; index < ROOTS_USED; index++) begin
      dirty_any |= root[index].dirty;
    end
  end

  // no mixed state: the first level reads the node of the packet's own rule set
  a_pointer_of_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##ROOT_CYCLES walk_s2.valid &&
      walk_s2.read == $past(lookup_expect.valid, ROOT_CYCLES) &&
      (!walk_s2.read || walk_s2.node_base ==
       LPM_NODE_ADDRESS_W'($past(lookup_expect.node, ROOT_CYCLES))))
  else fail("a_pointer_of_generation");

  for (genvar parity = 0; parity < 2; parity++) begin : g_generation
    a_views_match_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        root_open && live[parity] |-> views_ok[parity])
    else fail("a_views_match_shadow");
  end

  a_pending_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase == PHASE_IDLE && !flip && !discard |-> !dirty_any)
  else fail("a_pending_clean");

  c_lookup_across_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && lookup_parity == owner_parity && root[lookup_root].dirty ##1 flip);

  c_lookup_across_discard :
  cover property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && root[lookup_root].dirty ##1 discard);

endmodule

bind dmt_lpm_root_env dmt_lpm_root_checker #(
    .ROOTS_USED(ROOTS_USED)
) u_dmt_lpm_root_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .lookup_valid (lookup_valid),
    .lookup_parity(lookup_parity),
    .lookup_root  (env_lookup_root),
    .lookup_expect(expect_pointer),
    .walk_s2      (u_engine.u_root.walk_s2),
    .phase        (phase_q),
    .gen_parity   (gen_parity_q),
    .owner_parity (owner_parity_q),
    .flip         (flip_q),
    .discard      (discard_q),
    .shadow       (shadow_q),
    .root_open    (lpm_init_done),
    .root         (root)
);
