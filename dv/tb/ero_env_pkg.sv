package ero_env_pkg;
  import ero_pkg::*;
  import ero_model_pkg::*;
  import ero_bfm_pkg::*;

  `include "ero_env_regs.svh"
  `include "ero_env_intake.svh"
  `include "ero_env.svh"
  `include "ero_env_tests.svh"
  `include "ero_env_tx.svh"
  `include "ero_env_tx_tests.svh"
  `include "ero_env_fence_tests.svh"
  `include "ero_env_ctl_tests.svh"
  `include "ero_env_target_tests.svh"
  `include "ero_env_credit_tests.svh"
  `include "ero_env_capsule_tests.svh"
  `include "ero_env_fence_drain_tests.svh"
  `include "ero_env_wr_cap_tests.svh"
  `include "ero_env_commit_fence_tests.svh"

endpackage
