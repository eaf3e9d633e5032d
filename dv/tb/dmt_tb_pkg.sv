package dmt_tb_pkg;

  import dmt_pkg::*;

  // Engines the model takes as built. While one is clear, its tables always miss and its
  // commands complete with BAD_COMMAND, failing an open bundle: ACL_ADD, ACL_DELETE, ACL_MASK
  // and ACL_OWNER for the ACL tables 1 and 5, ROUTE_ADD and ROUTE_DELETE for the route table 3.
  parameter bit MODEL_ACL_ENGINES = 1'b1;
  parameter bit MODEL_ROUTE_ENGINE = 1'b1;

  `include "dmt_tb_items.svh"
  `include "dmt_tb_model.svh"
  `include "dmt_tb_agents.svh"
  `include "dmt_tb_coverage.svh"
  `include "dmt_tb_env.svh"
  `include "dmt_tb_test.svh"
  `include "dmt_tb_tests_lookup.svh"
  `include "dmt_tb_tests_bundle.svh"
  `include "dmt_tb_tests_acl.svh"
  `include "dmt_tb_tests_port.svh"
  `include "dmt_tb_tests_walks.svh"
  `include "dmt_tb_tests_route.svh"
  `include "dmt_tb_tests_trie.svh"
  `include "dmt_tb_tests_directed.svh"
  `include "dmt_tb_tests_stash.svh"
  `include "dmt_tb_tests_pressure.svh"
  `include "dmt_tb_tests_cuckoo.svh"
  `include "dmt_tb_tests_walk_mix.svh"
  `include "dmt_tb_tests_walk_pace.svh"

endpackage
